/* ============================================================================
 * hly_model.h : transaction-level reference model interface
 * ============================================================================ */

#ifndef HLY_MODEL_H
#define HLY_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* AXI responses as bits of an allowed-response mask */
#define HLY_RESP_OKAY   0
#define HLY_RESP_EXOKAY 1
#define HLY_RESP_SLVERR 2
#define HLY_RESP_DECERR 3

/* Set-up */
void hly_model_reset(void);
void hly_model_config(int slices, int sets);
void hly_model_line_seed(int64_t la, const uint32_t *data);
int64_t hly_model_next_unseeded(void);
void hly_model_forget(void);

/* Registers: predicted PSLVERR, or -1 where the register is not modelled */
int hly_model_apb_write(int addr, int data, int strb, int64_t cycle);
int hly_model_apb_read(int addr, int *data);
int hly_model_bw_ctrl(int part);
void hly_model_commit_done(void);
int hly_model_commit_pending(void);

/* Memory error ranges in translated addresses, hi inclusive */
void hly_model_mem_rd_err(int64_t lo, int64_t hi, int resp);
void hly_model_mem_wr_err(int64_t lo, int64_t hi, int resp);
void hly_model_mem_err_clear(void);

/* Writes: AW at its handshake, then every W beat the host will send */
int64_t hly_model_aw(int port, int id, int64_t addr, int len, int size, int burst, int lock,
                     int user, int64_t cycle);
void hly_model_w_beat(int64_t handle, const uint32_t *data, unsigned strb, int last);
void hly_model_w_end(int64_t handle);
int hly_model_b(int64_t handle, int resp, int64_t cycle);

/* Reads: AR at its handshake, each R beat as it arrives, then the end */
int64_t hly_model_ar(int port, int id, int64_t addr, int len, int size, int burst, int lock,
                     int user, int64_t cycle);
int hly_model_r_beat(int64_t handle, int beat, const uint32_t *data, int resp, int64_t cycle);
void hly_model_r_end(int64_t handle, int64_t cycle);

/* Stash: each beat of a burst as it is taken, then the header with its last
 * beat; the end returns the burst's number in its port's burst order. The
 * calls without a port are those of stash port 0. */
void hly_model_stash_on(int on);
void hly_model_stash_port_beat(int port, const uint32_t *data, int64_t keep);
int hly_model_stash_port_end(int port, const uint32_t *user, int64_t cycle);
void hly_model_stash_port_record(int port, int index, uint32_t *rec);
int64_t hly_model_stash_port_record_la(int port, int index);
int hly_model_stash_port_field(int port, int index, int which);
int hly_model_stash_port_count(int port);
int hly_model_stash_port_retired_count(int port);
int hly_model_stash_port_retired(int port, int rec_prod, int64_t cycle);
int64_t hly_model_stash_port_rec(int port, int which);
int hly_model_stash_log_causes_of(int source);
void hly_model_stash_beat(const uint32_t *data, int64_t keep);
int hly_model_stash_end(const uint32_t *user, int64_t cycle);
void hly_model_stash_record(int index, uint32_t *rec);
int64_t hly_model_stash_record_la(int index);
int hly_model_stash_field(int index, int which);
int hly_model_stash_count(void);
int hly_model_stash_retired_count(void);
int hly_model_stash_retired(int rec_prod, int64_t cycle);
int hly_model_stash_errlog(int which);
int64_t hly_model_stash_ring(int ring, int which);
int64_t hly_model_stash_class(int channel, int cls);
int hly_model_stash_expect(int channel);
void hly_model_apb_result(int addr, int data, int strb, int err);
int64_t hly_model_stash_rec(int which);
int hly_model_stash_ring_wmark(void);
int hly_model_stash_log_causes(void);
void hly_model_errlog_add(int cause, int source, int64_t addr, int64_t cycle);

/* Trigger capture: a record as read back ties or rules out the open trigger
 * (0 settled, 2 not yet, 1 fault), the expected CAP_MISS and CAP_LOCK causes,
 * ring figures, the settled content of a ring line and CAP_STATUS as read */
int hly_model_cap_seen(int port, int index, const uint32_t *rec);
int hly_model_cap_causes(void);
int64_t hly_model_cap_ring(int ring, int which);
int hly_model_cap_line(int ring, int offset, uint32_t *data);
int hly_model_cap_status_seen(int ring, int value);

/* Register races: an episode logs bursts and stash register writes, and is
 * resolved against the records read back */
void hly_model_race_begin(int slack, int64_t cycle);
int64_t hly_model_race_probe(int index);
void hly_model_race_line(int index, int matches);
int hly_model_race_commits(void);
void hly_model_race_first(int index, int64_t cycle);
void hly_model_race_seen(int index, const uint32_t *rec);
int64_t hly_model_race_rec_slot(int slot);
int hly_model_race_rec_first(const uint32_t *rec);
void hly_model_race_final(int ring, int64_t loss, int cons, int expect);
int hly_model_race_resolve(int64_t cycle);
int64_t hly_model_race_stat(int which);
int64_t hly_model_race_cut(int index);

/* Results */
const char *hly_model_msg(void);
int hly_model_slices_seen(void);
int64_t hly_model_stat(int which);
int hly_model_slice_of(int64_t la);
int64_t hly_model_translate(int64_t addr);

/* Write history and memory image checks */
int hly_model_written_count(void);
int64_t hly_model_written_line(int index);
int64_t hly_model_written_first(int index);
int hly_model_mem_write_check(int64_t addr, const uint32_t *data, const uint32_t *strb);
int64_t hly_model_hold(int64_t cycle);
void hly_model_release(int64_t handle, int64_t cycle);
int hly_model_line_check(int64_t la, const uint32_t *data, int64_t hold, int64_t cycle);

#ifdef __cplusplus
}
#endif

#endif
