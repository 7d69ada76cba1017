// ============================================================================
// hly_model_pkg.sv : DPI-C imports of the reference model
// ============================================================================

package hly_model_pkg;

  // Responses
  localparam int RESP_OKAY = 0;
  localparam int RESP_EXOKAY = 1;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // Statistics of hly_model_stat
  localparam int STAT_READS = 0;
  localparam int STAT_WRITES = 1;
  localparam int STAT_BEATS = 2;
  localparam int STAT_BYTES_CHECKED = 3;
  localparam int STAT_RESP_OKAY = 4;
  localparam int STAT_RESP_SLVERR = 5;
  localparam int STAT_RESP_DECERR = 6;
  localparam int STAT_CONSUMES = 7;
  localparam int STAT_UNCACHED = 8;
  localparam int STAT_BYPASS = 9;
  localparam int STAT_FULL_LINE = 10;
  localparam int STAT_BYTES_UNDEFINED = 11;

  // Set-up
  import "DPI-C" function void hly_model_reset();
  import "DPI-C" function void hly_model_config(
    int slices,
    int sets
  );
  import "DPI-C" function void hly_model_line_seed(
    longint la,
    input bit [511:0] data
  );
  import "DPI-C" function longint hly_model_next_unseeded();
  import "DPI-C" function void hly_model_forget();

  // Registers
  import "DPI-C" function int hly_model_apb_write(
    int addr,
    int data,
    int strb,
    longint cycle
  );
  import "DPI-C" function int hly_model_apb_read(
    int addr,
    output int data
  );
  import "DPI-C" function int hly_model_bw_ctrl(int part);
  import "DPI-C" function void hly_model_commit_done();
  import "DPI-C" function int hly_model_commit_pending();

  // Memory error ranges
  import "DPI-C" function void hly_model_mem_rd_err(
    longint lo,
    longint hi,
    int resp
  );
  import "DPI-C" function void hly_model_mem_wr_err(
    longint lo,
    longint hi,
    int resp
  );
  import "DPI-C" function void hly_model_mem_err_clear();

  // Writes
  import "DPI-C" function longint hly_model_aw(
    int port,
    int id,
    longint addr,
    int len,
    int size,
    int burst,
    int lock,
    int user,
    longint cycle
  );
  import "DPI-C" function void hly_model_w_beat(
    longint handle,
    input bit [255:0] data,
    int unsigned strb,
    int last
  );
  import "DPI-C" function void hly_model_w_end(longint handle);
  import "DPI-C" function int hly_model_b(
    longint handle,
    int resp,
    longint cycle
  );

  // Reads
  import "DPI-C" function longint hly_model_ar(
    int port,
    int id,
    longint addr,
    int len,
    int size,
    int burst,
    int lock,
    int user,
    longint cycle
  );
  import "DPI-C" function int hly_model_r_beat(
    longint handle,
    int beat,
    input bit [255:0] data,
    int resp,
    longint cycle
  );
  import "DPI-C" function void hly_model_r_end(
    longint handle,
    longint cycle
  );

  // Stash record fields of hly_model_stash_field
  localparam int FIELD_CLASS = 0;
  localparam int FIELD_REASON = 1;
  localparam int FIELD_RING = 2;
  localparam int FIELD_OFFSET = 3;
  localparam int FIELD_LINES = 4;
  localparam int FIELD_LOST = 5;
  localparam int FIELD_STORED = 6;
  localparam int FIELD_CHANNEL = 7;
  localparam int FIELD_SEQ = 8;

  // Ring figures of hly_model_stash_ring
  localparam int RING_RESERVED = 0;
  localparam int RING_VISIBLE = 1;
  localparam int RING_CONSUMER = 2;
  localparam int RING_LOST = 3;
  localparam int RING_FILL = 4;
  localparam int RING_ENTRIES = 5;

  // Stash
  import "DPI-C" function void hly_model_stash_on(int on);
  import "DPI-C" function void hly_model_stash_beat(
    input bit [511:0] data,
    longint keep
  );
  import "DPI-C" function int hly_model_stash_end(
    input bit [159:0] user,
    longint cycle
  );
  import "DPI-C" function void hly_model_stash_record(
    int index,
    output bit [511:0] rec
  );
  import "DPI-C" function longint hly_model_stash_record_la(int index);
  import "DPI-C" function int hly_model_stash_field(
    int index,
    int which
  );
  import "DPI-C" function int hly_model_stash_count();
  import "DPI-C" function int hly_model_stash_retired_count();
  import "DPI-C" function int hly_model_stash_retired(
    int rec_prod,
    longint cycle
  );
  import "DPI-C" function int hly_model_stash_errlog(int which);
  import "DPI-C" function longint hly_model_stash_ring(
    int ring,
    int which
  );
  import "DPI-C" function longint hly_model_stash_class(
    int channel,
    int cls
  );
  import "DPI-C" function int hly_model_stash_expect(int channel);
  import "DPI-C" function longint hly_model_stash_rec(int which);
  import "DPI-C" function int hly_model_stash_ring_wmark();
  import "DPI-C" function int hly_model_stash_log_causes();
  import "DPI-C" function int hly_model_stash_log_causes_of(int source);
  import "DPI-C" function void hly_model_errlog_add(
    int cause,
    int source,
    longint addr,
    longint cycle
  );

  // Stash by port, the calls above being those of port 0
  import "DPI-C" function void hly_model_stash_port_beat(
    int port,
    input bit [511:0] data,
    longint keep
  );
  import "DPI-C" function int hly_model_stash_port_end(
    int port,
    input bit [159:0] user,
    longint cycle
  );
  import "DPI-C" function void hly_model_stash_port_record(
    int port,
    int index,
    output bit [511:0] rec
  );
  import "DPI-C" function longint hly_model_stash_port_record_la(
    int port,
    int index
  );
  import "DPI-C" function int hly_model_stash_port_field(
    int port,
    int index,
    int which
  );
  import "DPI-C" function int hly_model_stash_port_count(int port);
  import "DPI-C" function int hly_model_stash_port_retired_count(int port);
  import "DPI-C" function int hly_model_stash_port_retired(
    int port,
    int rec_prod,
    longint cycle
  );
  import "DPI-C" function longint hly_model_stash_port_rec(
    int port,
    int which
  );

  // Capture figures of hly_model_cap_ring
  localparam int CAPF_STATUS = 0;
  localparam int CAPF_MISSED = 1;
  localparam int CAPF_LINES = 2;
  localparam int CAPF_UNSETTLED = 3;
  localparam int CAPF_UNRESOLVED = 4;
  localparam int CAPF_TRIGGER = 5;
  localparam int CAPF_END = 6;
  localparam int CAPF_LOCKS = 7;
  localparam int CAPF_CURSOR = 8;

  // Trigger capture
  import "DPI-C" function int hly_model_cap_seen(
    int port,
    int index,
    input bit [511:0] rec
  );
  import "DPI-C" function int hly_model_cap_causes();
  import "DPI-C" function longint hly_model_cap_ring(
    int ring,
    int which
  );
  import "DPI-C" function int hly_model_cap_line(
    int ring,
    int offset,
    output bit [511:0] data
  );
  import "DPI-C" function int hly_model_cap_status_seen(
    int ring,
    int value
  );

  // Register races: bursts and writes are logged, then resolved on the records
  import "DPI-C" function void hly_model_race_begin(
    int slack,
    longint cycle
  );
  import "DPI-C" function longint hly_model_race_probe(int index);
  import "DPI-C" function void hly_model_race_line(
    int index,
    int found
  );
  import "DPI-C" function int hly_model_race_commits();
  import "DPI-C" function void hly_model_race_first(
    int index,
    longint cycle
  );
  import "DPI-C" function void hly_model_race_seen(
    int index,
    input bit [511:0] rec
  );
  import "DPI-C" function longint hly_model_race_rec_slot(int slot);
  import "DPI-C" function int hly_model_race_rec_first(input bit [511:0] rec);
  import "DPI-C" function void hly_model_race_final(
    int ring,
    longint loss,
    int cons,
    int expect_seq
  );
  import "DPI-C" function int hly_model_race_resolve(longint cycle);
  import "DPI-C" function longint hly_model_race_stat(int which);
  import "DPI-C" function longint hly_model_race_cut(int index);
  import "DPI-C" function void hly_model_apb_result(
    int addr,
    int data,
    int strb,
    int err
  );

  // Results
  import "DPI-C" function string hly_model_msg();
  import "DPI-C" function int hly_model_slices_seen();
  import "DPI-C" function longint hly_model_stat(int which);
  import "DPI-C" function int hly_model_slice_of(longint la);
  import "DPI-C" function longint hly_model_translate(longint addr);

  // Write history and memory image checks
  import "DPI-C" function int hly_model_written_count();
  import "DPI-C" function longint hly_model_written_line(int index);
  import "DPI-C" function longint hly_model_written_first(int index);
  import "DPI-C" function int hly_model_mem_write_check(
    longint addr,
    input bit [511:0] data,
    input bit [63:0] strb
  );
  import "DPI-C" function longint hly_model_hold(longint cycle);
  import "DPI-C" function void hly_model_release(
    longint handle,
    longint cycle
  );
  import "DPI-C" function int hly_model_line_check(
    longint la,
    input bit [511:0] data,
    longint hold,
    longint cycle
  );

endpackage
