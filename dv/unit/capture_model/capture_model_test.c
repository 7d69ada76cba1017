/* ============================================================================
 * capture_model_test.c : directed checks of the model's trigger capture
 * ============================================================================ */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../model/hly_model.h"

/* ----------------------------------------------------------------------------
 * Set-up and helpers
 * ---------------------------------------------------------------------------- */

#define RING_CTRL(r)  (0x400 + 32 * (r))
#define CAP(r)        (0x300 + 32 * (r))
#define SEG_LINES     1024
#define WRAP          0x80000000u

enum { F_STATUS, F_MISSED, F_LINES, F_UNSETTLED, F_UNRESOLVED, F_TRIGGER, F_END, F_LOCKS, F_CURSOR };

static int errors;
static int checks;
static int64_t now = 100;
static int sent;
static int retired;
static uint32_t seq;

static void expect(const char *what, int64_t got, int64_t want) {
  checks++;
  if (got != want) {
    errors++;
    printf("capture_model: %s: got %lld (0x%llx), expected %lld (0x%llx) %s\n", what, (long long)got,
           (unsigned long long)got, (long long)want, (unsigned long long)want, hly_model_msg());
  }
}

static uint32_t crc32_bytes(const uint8_t *bytes, int count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
  }
  return ~crc;
}

static int apb(int addr, uint32_t data) { return hly_model_apb_write(addr, (int)data, 0xF, now++); }

static uint32_t reg(int addr) {
  int value = 0;
  hly_model_apb_read(addr, &value);
  return (uint32_t)value;
}

static int reg_known(int addr) {
  int value;
  return hly_model_apb_read(addr, &value);
}

/* Ring 0 of port 0 in one 1 MiB window, the record ring, channel 0 */
static void setup(uint32_t log2_segs, uint32_t post) {
  hly_model_reset();
  hly_model_config(8, 64);
  hly_model_stash_on(1);
  apb(0x110, 0x1u | 0x2u | (1u << 2) | (1u << 5));
  apb(0x114, 0x010);
  apb(0x118, 0x010);
  apb(0x11C, 0x110);
  apb(0x00C, 1);
  hly_model_commit_done();
  apb(0x504, 0x120);
  apb(0x508, 1);
  apb(0x500, 1u | (2u << 5));
  apb(0x604, 0);
  apb(0x600, 1);
  apb(RING_CTRL(0) + 4, 0x010);
  expect("CAP_CTRL", apb(CAP(0), log2_segs), 0);
  expect("CAP_POST", apb(CAP(0) + 4, post), 0);
  expect("RING_CTRL capture", apb(RING_CTRL(0), 1u | (3u << 1) | (1u << 8)), 0);
  sent = 0;
  retired = 0;
  seq = 0;
}

/* One burst of `lines` lines on channel 0, taken at the current cycle */
static int burst(int lines) {
  uint8_t payload[64 * 64];
  uint32_t beat[16];
  uint32_t user[5];
  for (int k = 0; k < lines * 64; k++) payload[k] = (uint8_t)(seq * 13 + (uint32_t)k * 7 + 1);
  for (int b = 0; b < lines; b++) {
    memcpy(beat, payload + 64 * b, 64);
    hly_model_stash_port_beat(0, beat, -1);
  }
  user[0] = seq++;
  user[1] = 0;
  user[2] = 0;
  user[3] = crc32_bytes(payload, lines * 64);
  user[4] = (uint32_t)(64 * lines);
  now += 2;
  sent++;
  return hly_model_stash_port_end(0, user, now);
}

/* REC_PROD read showing the first `count` records */
static void retire(int count) {
  retired = count;
  now += 2;
  expect("REC_PROD", hly_model_stash_port_retired(0, count, now), 0);
}

static uint32_t word(int index, int w) {
  uint32_t rec[16];
  hly_model_stash_port_record(0, index, rec);
  return rec[w];
}

/* A record as the block would write it, with word 10 replaced */
static int seen(int index, uint32_t word10) {
  uint32_t rec[16];
  hly_model_stash_port_record(0, index, rec);
  rec[10] = word10;
  return hly_model_cap_seen(0, index, rec);
}

/* ----------------------------------------------------------------------------
 * Cases
 * ---------------------------------------------------------------------------- */

/* Trigger on a quiet port: the next burst is the trigger burst */
static void case_quiet(void) {
  setup(4, 100);
  expect("segment lines", hly_model_cap_ring(0, F_LINES), SEG_LINES);
  for (int k = 0; k < 20; k++) burst(64);
  retire(20);
  expect("offset of burst 19 after the segment wrap", word(19, 7), (19 * 64) % SEG_LINES);
  expect("RING_PROD after a segment wrap", reg(RING_CTRL(0) + 0xC), WRAP | 256);
  expect("trigger accepted", apb(CAP(0) + 8, 1), 0);
  expect("CAP_STATUS armed", reg(CAP(0) + 0x10), (1u << 28) | (1u << 20));
  expect("second trigger refused", apb(CAP(0) + 8, 1), 1);
  expect("CAP_MISSED", reg(CAP(0) + 0x14), 1);
  expect("causes", hly_model_cap_causes(), 1 << 21);
  burst(64);
  burst(64);
  burst(64);
  expect("trigger burst word 10", word(20, 10), 0x100);
  expect("trigger burst offset", word(20, 7), 256);
  expect("end burst word 10", word(21, 10), 0x200);
  expect("burst after the end in segment 1", word(22, 10), 1);
  expect("burst after the end at the segment start", word(22, 7), SEG_LINES);
  expect("trigger recorded", hly_model_cap_ring(0, F_TRIGGER), 20);
  expect("end recorded", hly_model_cap_ring(0, F_END), 21);
  expect("no lock before retirement", hly_model_cap_ring(0, F_LOCKS), 0);
  retire(22);
  expect("locked at the end burst's retirement", hly_model_cap_ring(0, F_STATUS), 1u | (1u << 16));
  expect("CAP_STATUS not predicted while a burst is out", reg_known(CAP(0) + 0x10), 0);
  expect("lock cause", hly_model_cap_causes() & (1 << 22), 1 << 22);
  retire(23);
  expect("RING_PROD in the new segment keeps its wrap bit", reg(RING_CTRL(0) + 0xC), WRAP | (SEG_LINES + 64));
  {
    uint32_t data[16];
    expect("owner of line 256", hly_model_cap_line(0, 256, data), 20);
    expect("owner of line 1024", hly_model_cap_line(0, SEG_LINES, data), 22);
    expect("owner of line 0", hly_model_cap_line(0, 0, data), 16);
  }
  expect("seen of a settled record", seen(20, 0x100), 0);
  expect("seen of a flag on a settled burst", seen(19, 0x100), 1);

  /* Free, and a CAP_FREE bit of a segment that is not locked */
  expect("CAP_FREE", apb(CAP(0) + 0xC, 0xFFFF), 0);
  expect("freed", reg(CAP(0) + 0x10), 1u << 16);
  apb(0x020, 1u << 21);
  expect("CAP_MISS cleared", hly_model_cap_causes(), 1 << 22);
}

/* Settings and their refusals */
static void case_settings(void) {
  setup(1, 0);
  expect("CAP_CTRL while enabled", apb(CAP(0), 2), 1);
  expect("CAP_POST while enabled", apb(CAP(0) + 4, 2), 1);
  expect("RING_CTRL disable", apb(RING_CTRL(0), (3u << 1) | (1u << 8)), 0);
  expect("LOG2_SEGS 0", apb(CAP(0), 0), 1);
  expect("LOG2_SEGS 5", apb(CAP(0), 5), 1);
  expect("LOG2_SEGS 4", apb(CAP(0), 4), 0);
  expect("CAP_POST at segment lines minus 64", apb(CAP(0) + 4, SEG_LINES - 64), 0);
  expect("CAP_POST above", apb(CAP(0) + 4, SEG_LINES - 63), 1);
  expect("CAP_POST kept", reg(CAP(0) + 4), SEG_LINES - 64);
  expect("trigger on a disabled ring", apb(CAP(0) + 8, 1), 1);
  expect("trigger without bit 0", apb(CAP(0) + 8, 2), 0);
  expect("CAP_MISSED", reg(CAP(0) + 0x14), 1);
  expect("RING_SIZE 2", apb(RING_CTRL(0) + 8, 2), 0);
  expect("CAP_POST for 2 MiB", apb(CAP(0) + 4, 2 * SEG_LINES - 64), 0);
  expect("RING_SIZE 1", apb(RING_CTRL(0) + 8, 1), 0);
  expect("enable with CAP_POST out of range", apb(RING_CTRL(0), 1u | (3u << 1) | (1u << 8)), 1);
  expect("enable as drop-newest", apb(RING_CTRL(0), 1u | (2u << 1) | (1u << 8)), 0);
  expect("RING_CTRL disable", apb(RING_CTRL(0), (2u << 1) | (1u << 8)), 0);
  expect("CAP_POST in range", apb(CAP(0) + 4, 64), 0);
  apb(RING_CTRL(0) + 8, 0);
  expect("enable a ring of size 0", apb(RING_CTRL(0), 1u | (3u << 1) | (1u << 8)), 1);
  expect("RING_SIZE 1", apb(RING_CTRL(0) + 8, 1), 0);
  expect("enable", apb(RING_CTRL(0), 1u | (3u << 1) | (1u << 8)), 0);
  expect("CAP_STATUS", reg(CAP(0) + 0x10), 0);
  expect("CAP_STATUS write", apb(CAP(0) + 0x10, 0), 1);
  expect("CAP_MISSED write", apb(CAP(0) + 0x14, 0), 1);
  expect("unmapped +0x18", apb(CAP(0) + 0x18, 0), 1);
  expect("RING_WMARK cause never set by a capture ring", hly_model_stash_ring_wmark(), 0);

  /* Every other segment locked: the trigger is refused */
  for (int s = 1; s < 16; s++) {
    expect("trigger", apb(CAP(0) + 8, 1), 0);
    burst(64);
    expect("end burst", word(sent - 1, 10), (uint32_t)(s - 1) | 0x300);
    burst(64);
    retire(sent);
  }
  expect("all but the active locked", reg(CAP(0) + 0x10), 0x7FFFu | (15u << 16));
  expect("trigger with no free segment", apb(CAP(0) + 8, 1), 1);
  apb(CAP(0) + 0xC, 1u << 3);
  expect("trigger after a free", apb(CAP(0) + 8, 1), 0);
  expect("reserved segment", (reg(CAP(0) + 0x10) >> 20) & 15, 3);
}

/* A trigger written during traffic is tied to a burst by its record */
static void case_racing(void) {
  setup(4, 64);
  for (int k = 0; k < 4; k++) burst(64);
  retire(1);
  expect("trigger accepted", apb(CAP(0) + 8, 1), 0);
  expect("unresolved", hly_model_cap_ring(0, F_UNRESOLVED), 1);
  expect("CAP_STATUS not predicted", reg_known(CAP(0) + 0x10), 0);
  burst(64);
  burst(64);
  burst(64);
  retire(7);
  expect("burst 0 settled", seen(0, 0), 0);
  expect("flag on a burst counted before the write", seen(0, 0x100), 1);
  hly_model_reset();

  setup(4, 64);
  for (int k = 0; k < 4; k++) burst(64);
  retire(1);
  apb(CAP(0) + 8, 1);
  burst(64);
  burst(64);
  retire(6);
  expect("burst 1 ruled out", seen(1, 0), 0);
  expect("burst 3 waits", hly_model_cap_ring(0, F_UNSETTLED), 4);
  expect("burst 2 tied", seen(2, 0x300), 0);
  expect("trigger burst", hly_model_cap_ring(0, F_TRIGGER), 2);
  expect("end burst too", word(2, 10), 0x300);
  expect("burst 3 in segment 1", word(3, 7), SEG_LINES);
  expect("burst 5 in segment 1", word(5, 7), SEG_LINES + 128);
  expect("locked", reg(CAP(0) + 0x10), 1u | (1u << 16));
  hly_model_reset();

  setup(4, 64);
  for (int k = 0; k < 3; k++) burst(64);
  apb(CAP(0) + 8, 1);
  burst(64);
  retire(4);
  expect("burst 0", seen(0, 0), 0);
  expect("burst 1", seen(1, 0), 0);
  expect("burst 2", seen(2, 0), 0);
  expect("missing flag on the first burst after the write", seen(3, 0), 1);
  hly_model_reset();

  setup(4, 64);
  for (int k = 0; k < 3; k++) burst(64);
  apb(CAP(0) + 8, 1);
  burst(64);
  burst(64);
  retire(5);
  expect("burst 0", seen(0, 0), 0);
  expect("flag past the bound", seen(4, 0x100), 1);
  hly_model_reset();

  setup(4, 64);
  for (int k = 0; k < 3; k++) burst(64);
  apb(CAP(0) + 8, 1);
  burst(64);
  retire(4);
  expect("flag on burst 1 with burst 0 unchecked", seen(1, 0x300), 0);
  expect("burst 0 before it", word(0, 10), 0);
  expect("burst 1 both", word(1, 10), 0x300);
  expect("burst 2 in segment 1", word(2, 7), SEG_LINES);
  expect("burst 2 checked with its segment", seen(2, 1), 0);
  expect("burst 2 with another segment", seen(2, 0), 1);
}

/* An end burst that wraps the segment end, and POST at its largest */
static void case_wrap(void) {
  setup(4, SEG_LINES - 64);
  for (int k = 0; k < 15; k++) burst(64);
  burst(40);
  retire(16);
  expect("trigger", apb(CAP(0) + 8, 1), 0);
  expect("trigger burst", burst(64), 16);
  for (int k = 0; k < 13; k++) burst(64);
  expect("end burst", burst(64), 30);
  expect("end burst word 10", word(30, 10), 0x200);
  expect("end burst offset", word(30, 7), 872);
  expect("burst after the end", burst(64), 31);
  retire(32);
  {
    uint32_t data[16];
    expect("trigger burst kept", hly_model_cap_line(0, 1000, data), 16);
    expect("trigger burst wrapped", hly_model_cap_line(0, 39, data), 16);
    expect("end burst", hly_model_cap_line(0, 935, data), 30);
    expect("pre-trigger line kept", hly_model_cap_line(0, 936, data), 14);
  }
  expect("RING_PROD keeps the wrap of the trigger burst", reg(RING_CTRL(0) + 0xC), WRAP | (SEG_LINES + 64));
  hly_model_reset();

  setup(4, 0);
  for (int k = 0; k < 15; k++) burst(64);
  burst(40);
  retire(16);
  apb(CAP(0) + 8, 1);
  burst(64);
  burst(8);
  retire(18);
  expect("trigger and end burst", word(16, 10), 0x300);
  expect("RING_PROD wrapped at the segment end", reg(RING_CTRL(0) + 0xC), WRAP | (SEG_LINES + 8));
  expect("closing segment locked", reg(CAP(0) + 0x10), 1u | (1u << 16));
}

/* Enable clears the capture state, and a retirement after it locks nothing */
static void case_enable(void) {
  setup(4, 128);
  apb(CAP(0) + 8, 1);
  burst(64);
  burst(64);
  burst(64);
  expect("disable", apb(RING_CTRL(0), (3u << 1) | (1u << 8)), 0);
  expect("enable", apb(RING_CTRL(0), 1u | (3u << 1) | (1u << 8)), 0);
  retire(3);
  expect("no lock after the enable", reg(CAP(0) + 0x10), 0);
  expect("no lock cause", hly_model_cap_causes() & (1 << 22), 0);
  expect("RING_PROD not moved", reg(RING_CTRL(0) + 0xC), 0);
  burst(64);
  retire(4);
  expect("first burst of the enabled period", word(3, 7), 0);
}

int hly_capture_model_test(void) {
  errors = 0;
  checks = 0;
  case_quiet();
  case_settings();
  case_racing();
  case_wrap();
  case_enable();
  printf("capture_model: %d checks, %d errors\n", checks, errors);
  return errors;
}

#ifdef CAPTURE_MODEL_MAIN
int main(void) { return hly_capture_model_test() != 0; }
#endif
