// ============================================================================
// hly_regs_map.c : register map built from the software header
// ============================================================================

#include <stdio.h>
#include <string.h>

#include "../../sw/hly_regs.h"

// The simulator may build this file as C++, so the DPI entries keep C names
#ifdef __cplusplus
extern "C" {
#endif

// ============================================================================
// Table
// ============================================================================

// Access kinds, as the SystemVerilog side numbers them
enum {
  KIND_RW = 0,
  KIND_RO = 1,
  KIND_WO = 2,
  KIND_W1C = 3,
  KIND_CONS = 4,
  KIND_CLEAR = 5,
  KIND_COUNTER = 6,
  KIND_WIN_CTRL = 7,
  KIND_BW_CTRL = 8
};

#define MAX_ENTRIES 1024
#define NAME_LEN 32
#define ALL_BITS 0xFFFFFFFFu

// Offsets and field masks come from the header. Reset values and access
// kinds are those of the specification's register tables.
typedef struct {
  unsigned addr;
  unsigned mask;
  unsigned reset;
  unsigned write_only;
  unsigned keep;
  int kind;
  char name[NAME_LEN];
} entry_t;

static entry_t table[MAX_ENTRIES];
static int entries = 0;

static void add(unsigned addr, int kind, unsigned mask, unsigned reset, unsigned write_only,
                unsigned keep, const char *name) {
  if (entries >= MAX_ENTRIES) return;
  table[entries].addr = addr;
  table[entries].kind = kind;
  table[entries].mask = mask;
  table[entries].reset = reset;
  table[entries].write_only = write_only;
  table[entries].keep = keep;
  snprintf(table[entries].name, NAME_LEN, "%s", name);
  entries++;
}

static unsigned log2_of(int value) {
  unsigned result = 0;
  while ((1 << (result + 1)) <= value) result++;
  return result;
}

static void build(int slices, int sets) {
  char name[NAME_LEN];
  unsigned config;
  unsigned ptr_mask = HLY_PTR_OFFSET_MASK | HLY_PTR_WRAP_MASK;
  unsigned win_ctrl_mask = HLY_WIN_CTRL_EN_MASK | HLY_WIN_CTRL_CACHEABLE_MASK |
                           HLY_WIN_CTRL_MODE_MASK | HLY_WIN_CTRL_ISO_MASK |
                           HLY_WIN_CTRL_PART_MASK | HLY_WIN_CTRL_RING_MASK |
                           HLY_WIN_CTRL_NT_MASK | HLY_WIN_CTRL_DISCARD_MASK;
  unsigned maint_cmd_mask = HLY_MAINT_CMD_OP_MASK | HLY_MAINT_CMD_SCOPE_MASK |
                            HLY_MAINT_CMD_PART_MASK | HLY_MAINT_CMD_START_MASK;
  entries = 0;

  // Global registers
  config = HLY_FIELD_SET(HLY_CONFIG_LOG2_SLICES, log2_of(slices)) |
           HLY_FIELD_SET(HLY_CONFIG_LOG2_SETS, log2_of(sets)) | HLY_FIELD_SET(HLY_CONFIG_WAYS, 16);
  add(HLY_ID, KIND_RO, ALL_BITS, 0x484C5901u, 0, 0, "ID");
  add(HLY_CONFIG, KIND_RO,
      HLY_CONFIG_LOG2_SLICES_MASK | HLY_CONFIG_LOG2_SETS_MASK | HLY_CONFIG_WAYS_MASK, config, 0, 0,
      "CONFIG");

  // STATUS resets to 0, and INIT_DONE is set once the slices are initialized
  add(HLY_STATUS, KIND_RO,
      HLY_STATUS_INIT_DONE_MASK | HLY_STATUS_COMMIT_PENDING_MASK | HLY_STATUS_MAINT_BUSY_MASK,
      HLY_STATUS_INIT_DONE_MASK, 0, 0, "STATUS");
  add(HLY_COMMIT, KIND_WO, HLY_COMMIT_GO_MASK, 0, HLY_COMMIT_GO_MASK, HLY_COMMIT_GO_MASK, "COMMIT");
  add(HLY_AGE_LIMIT, KIND_RW, HLY_AGE_LIMIT_CYCLES_MASK, 64, 0, 0, "AGE_LIMIT");
  add(HLY_COALESCE_WAIT, KIND_RW, HLY_COALESCE_WAIT_CYCLES_MASK, 8, 0, 0, "COALESCE_WAIT");
  add(HLY_SCRUB_INTERVAL, KIND_RW, HLY_SCRUB_INTERVAL_CYCLES_MASK, 0, 0, 0, "SCRUB_INTERVAL");
  add(HLY_INT_CAUSE, KIND_W1C, HLY_INT_ALL, 0, 0, 0, "INT_CAUSE");
  add(HLY_INT_ENABLE, KIND_RW, HLY_INT_ALL, 0, 0, 0, "INT_ENABLE");
  add(HLY_ERRLOG_INFO, KIND_RO,
      HLY_ERRLOG_INFO_CAUSE_MASK | HLY_ERRLOG_INFO_SOURCE_MASK | HLY_ERRLOG_INFO_VALID_MASK, 0, 0,
      0, "ERRLOG_INFO");
  add(HLY_ERRLOG_ADDR_LO, KIND_RO, ALL_BITS, 0, 0, 0, "ERRLOG_ADDR_LO");
  add(HLY_ERRLOG_ADDR_HI, KIND_RO, HLY_ERRLOG_ADDR_HI_MASK, 0, 0, 0, "ERRLOG_ADDR_HI");
  add(HLY_ERRLOG_COUNT, KIND_CLEAR, HLY_ERRLOG_COUNT_COUNT_MASK | HLY_ERRLOG_COUNT_OVERFLOW_MASK,
      0, 0, 0, "ERRLOG_COUNT");
  for (unsigned p = 0; p < HLY_PARTS; p++) {
    snprintf(name, NAME_LEN, "PART_MASK[%u]", p);
    add(HLY_PART_MASK(p), KIND_RW, HLY_PART_MASK_WAYS_MASK, 0xFFFFu, 0, 0, name);
  }
  for (unsigned p = 0; p < HLY_PARTS; p++) {
    snprintf(name, NAME_LEN, "BW_CTRL[%u]", p);
    add(HLY_BW_CTRL(p), KIND_BW_CTRL,
        HLY_BW_CTRL_MODE_MASK | HLY_BW_CTRL_RATE_MASK | HLY_BW_CTRL_BURST_MASK, 0, 0, 0, name);
  }

  // Windows, shadow copies then active copies
  for (unsigned w = 0; w < HLY_WINDOWS; w++) {
    snprintf(name, NAME_LEN, "WIN_CTRL[%u]", w);
    add(HLY_WIN_SHADOW(w) + HLY_WIN_CTRL, KIND_WIN_CTRL, win_ctrl_mask, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "WIN_BASE[%u]", w);
    add(HLY_WIN_SHADOW(w) + HLY_WIN_BASE, KIND_RW, HLY_WIN_MB_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "WIN_LIMIT[%u]", w);
    add(HLY_WIN_SHADOW(w) + HLY_WIN_LIMIT, KIND_RW, HLY_WIN_MB_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "WIN_REMAP[%u]", w);
    add(HLY_WIN_SHADOW(w) + HLY_WIN_REMAP, KIND_RW, HLY_WIN_MB_MASK, 0, 0, 0, name);
  }
  for (unsigned w = 0; w < HLY_WINDOWS; w++) {
    snprintf(name, NAME_LEN, "active WIN_CTRL[%u]", w);
    add(HLY_WIN_ACTIVE(w) + HLY_WIN_CTRL, KIND_RO, win_ctrl_mask, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "active WIN_BASE[%u]", w);
    add(HLY_WIN_ACTIVE(w) + HLY_WIN_BASE, KIND_RO, HLY_WIN_MB_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "active WIN_LIMIT[%u]", w);
    add(HLY_WIN_ACTIVE(w) + HLY_WIN_LIMIT, KIND_RO, HLY_WIN_MB_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "active WIN_REMAP[%u]", w);
    add(HLY_WIN_ACTIVE(w) + HLY_WIN_REMAP, KIND_RO, HLY_WIN_MB_MASK, 0, 0, 0, name);
  }

  // Rings. EN stays clear, because an enabled ring refuses configuration.
  // INFLIGHT is read-only and reads 0 on the idle block, so it stays at 0.
  for (unsigned r = 0; r < HLY_RINGS; r++) {
    snprintf(name, NAME_LEN, "RING_CTRL[%u]", r);
    add(HLY_RING(r) + HLY_RING_CTRL, KIND_RW,
        HLY_RING_CTRL_EN_MASK | HLY_RING_CTRL_POLICY_MASK | HLY_RING_CTRL_PORT_MASK |
            HLY_RING_CTRL_CHANNEL_MAP_MASK | HLY_RING_CTRL_INFLIGHT_MASK,
        0, 0, HLY_RING_CTRL_EN_MASK | HLY_RING_CTRL_INFLIGHT_MASK, name);
    snprintf(name, NAME_LEN, "RING_BASE[%u]", r);
    add(HLY_RING(r) + HLY_RING_BASE, KIND_RW, HLY_RING_BASE_MB_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "RING_SIZE[%u]", r);
    add(HLY_RING(r) + HLY_RING_SIZE, KIND_RW, HLY_RING_SIZE_MB_MASK, 1, 0, 0, name);
    snprintf(name, NAME_LEN, "RING_PROD[%u]", r);
    add(HLY_RING(r) + HLY_RING_PROD, KIND_RO, ptr_mask, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "RING_CONS[%u]", r);
    add(HLY_RING(r) + HLY_RING_CONS, KIND_CONS, ptr_mask, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "RING_WMARK[%u]", r);
    add(HLY_RING(r) + HLY_RING_WMARK, KIND_RW, HLY_RING_WMARK_LINES_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "RING_LOSS_LO[%u]", r);
    add(HLY_RING(r) + HLY_RING_LOSS_LO, KIND_RO, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "RING_LOSS_HI[%u]", r);
    add(HLY_RING(r) + HLY_RING_LOSS_HI, KIND_RO, ALL_BITS, 0, 0, 0, name);
  }

  // Capture blocks. CAP_CTRL keeps bits 0 and 2 at reset, so LOG2_SEGS
  // reads 1 or 3, and CAP_POST keeps bits 23:12 clear, so every value lies
  // under the limit of a 1 MiB ring in two segments.
  for (unsigned r = 0; r < HLY_RINGS; r++) {
    snprintf(name, NAME_LEN, "CAP_CTRL[%u]", r);
    add(HLY_CAP(r) + HLY_CAP_CTRL, KIND_RW, HLY_CAP_CTRL_LOG2_SEGS_MASK, HLY_CAP_CTRL_RESET, 0,
        0x00000005u, name);
    snprintf(name, NAME_LEN, "CAP_POST[%u]", r);
    add(HLY_CAP(r) + HLY_CAP_POST, KIND_RW, HLY_CAP_POST_LINES_MASK, 0, 0, 0x00FFF000u, name);
    snprintf(name, NAME_LEN, "CAP_TRIGGER[%u]", r);
    add(HLY_CAP(r) + HLY_CAP_TRIGGER, KIND_WO, HLY_CAP_TRIGGER_GO_MASK, 0, HLY_CAP_TRIGGER_GO_MASK,
        HLY_CAP_TRIGGER_GO_MASK, name);
    snprintf(name, NAME_LEN, "CAP_FREE[%u]", r);
    add(HLY_CAP(r) + HLY_CAP_FREE, KIND_WO, HLY_CAP_FREE_SEGS_MASK, 0, HLY_CAP_FREE_SEGS_MASK,
        HLY_CAP_FREE_SEGS_MASK, name);
    snprintf(name, NAME_LEN, "CAP_STATUS[%u]", r);
    add(HLY_CAP(r) + HLY_CAP_STATUS, KIND_RO,
        HLY_CAP_STATUS_LOCKED_MASK | HLY_CAP_STATUS_ACTIVE_MASK | HLY_CAP_STATUS_RESERVED_MASK |
            HLY_CAP_STATUS_CLOSING_MASK | HLY_CAP_STATUS_STATE_MASK,
        0, 0, 0, name);
    snprintf(name, NAME_LEN, "CAP_MISSED[%u]", r);
    add(HLY_CAP(r) + HLY_CAP_MISSED, KIND_RO, ALL_BITS, 0, 0, 0, name);
  }

  // Record rings, one per stash port
  for (unsigned p = 0; p < HLY_STASH_PORTS; p++) {
    snprintf(name, NAME_LEN, "REC_CTRL[%u]", p);
    add(HLY_REC_CTRL(p), KIND_RW, HLY_REC_CTRL_EN_MASK | HLY_REC_CTRL_PART_MASK, 0, 0,
        HLY_REC_CTRL_EN_MASK, name);
    snprintf(name, NAME_LEN, "REC_BASE[%u]", p);
    add(HLY_REC_BASE(p), KIND_RW, HLY_REC_BASE_MB_MASK, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "REC_SIZE[%u]", p);
    add(HLY_REC_SIZE(p), KIND_RW, HLY_REC_SIZE_MB_MASK, 1, 0, 0, name);
    snprintf(name, NAME_LEN, "REC_PROD[%u]", p);
    add(HLY_REC_PROD(p), KIND_RO, ptr_mask, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "REC_CONS[%u]", p);
    add(HLY_REC_CONS(p), KIND_CONS, ptr_mask, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "REC_WMARK[%u]", p);
    add(HLY_REC_WMARK(p), KIND_RW, HLY_REC_WMARK_RECORDS_MASK, 0, 0, 0, name);
  }

  // Channels
  for (unsigned c = 0; c < HLY_CHANNELS; c++) {
    snprintf(name, NAME_LEN, "CH_CTRL[%u]", c);
    add(HLY_CHANNEL(c) + HLY_CH_CTRL, KIND_RW, HLY_CH_CTRL_EN_MASK | HLY_CH_CTRL_RESYNC_MASK, 0,
        HLY_CH_CTRL_RESYNC_MASK, 0, name);
    snprintf(name, NAME_LEN, "CH_START_SEQ[%u]", c);
    add(HLY_CHANNEL(c) + HLY_CH_START_SEQ, KIND_RW, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "CH_EXPECT[%u]", c);
    add(HLY_CHANNEL(c) + HLY_CH_EXPECT, KIND_RO, ALL_BITS, 0, 0, 0, name);
  }

  // Maintenance. START is never written here, so no operation starts.
  add(HLY_MAINT_CMD, KIND_RW, maint_cmd_mask, 0, HLY_MAINT_CMD_START_MASK,
      HLY_MAINT_CMD_START_MASK, "MAINT_CMD");
  add(HLY_MAINT_START_LO, KIND_RW, HLY_MAINT_ADDR_LO_MASK, 0, 0, 0, "MAINT_START_LO");
  add(HLY_MAINT_START_HI, KIND_RW, HLY_MAINT_ADDR_HI_MASK, 0, 0, 0, "MAINT_START_HI");
  add(HLY_MAINT_END_LO, KIND_RW, HLY_MAINT_ADDR_LO_MASK, 0, 0, 0, "MAINT_END_LO");
  add(HLY_MAINT_END_HI, KIND_RW, HLY_MAINT_ADDR_HI_MASK, 0, 0, 0, "MAINT_END_HI");
  add(HLY_MAINT_STATUS, KIND_RO, HLY_MAINT_STATUS_BUSY_MASK, 0, 0, 0, "MAINT_STATUS");
  add(HLY_MAINT_KEPT, KIND_RO, ALL_BITS, 0, 0, 0, "MAINT_KEPT");

  // Events. The counters read their snapshot, which has no reset value of its
  // own, so they are checked after a snapshot of the idle block.
  add(HLY_EVT_SNAPSHOT, KIND_WO, HLY_EVT_SNAPSHOT_GO_MASK, 0, HLY_EVT_SNAPSHOT_GO_MASK, 0,
      "EVT_SNAPSHOT");
  for (unsigned p = 0; p < HLY_PARTS; p++) {
    snprintf(name, NAME_LEN, "PART_OCC_LO[%u]", p);
    add(HLY_PART_OCC_LO(p), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "PART_OCC_HI[%u]", p);
    add(HLY_PART_OCC_HI(p), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "PART_HIT_LO[%u]", p);
    add(HLY_PART_HIT_LO(p), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "PART_HIT_HI[%u]", p);
    add(HLY_PART_HIT_HI(p), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "PART_MISS_LO[%u]", p);
    add(HLY_PART_MISS_LO(p), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    snprintf(name, NAME_LEN, "PART_MISS_HI[%u]", p);
    add(HLY_PART_MISS_HI(p), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
  }
  for (unsigned c = 0; c < HLY_CHANNELS; c++) {
    for (unsigned k = 0; k < HLY_CLASSES; k++) {
      snprintf(name, NAME_LEN, "CH_CLASS_LO[%u][%u]", c, k);
      add(HLY_CH_CLASS_LO(c, k), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
      snprintf(name, NAME_LEN, "CH_CLASS_HI[%u][%u]", c, k);
      add(HLY_CH_CLASS_HI(c, k), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    }
  }
  for (unsigned p = 0; p < HLY_PARTS; p++) {
    for (unsigned m = 0; m < HLY_MEM_PORTS; m++) {
      snprintf(name, NAME_LEN, "MEM_RD_LINES_LO[%u][%u]", p, m);
      add(HLY_MEM_RD_LINES_LO(p, m), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
      snprintf(name, NAME_LEN, "MEM_RD_LINES_HI[%u][%u]", p, m);
      add(HLY_MEM_RD_LINES_HI(p, m), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
      snprintf(name, NAME_LEN, "MEM_WR_LINES_LO[%u][%u]", p, m);
      add(HLY_MEM_WR_LINES_LO(p, m), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
      snprintf(name, NAME_LEN, "MEM_WR_LINES_HI[%u][%u]", p, m);
      add(HLY_MEM_WR_LINES_HI(p, m), KIND_COUNTER, ALL_BITS, 0, 0, 0, name);
    }
  }
}

// ============================================================================
// Header constants against the specification
// ============================================================================

typedef struct {
  const char *name;
  unsigned header;
  unsigned spec;
} constant_t;

#define SPEC(name, value) {#name, (unsigned)(name), (unsigned)(value)}

static const constant_t constants[] = {
    SPEC(HLY_ID_VALUE, 0x484C5901u),
    SPEC(HLY_AGE_LIMIT_RESET, 64),
    SPEC(HLY_COALESCE_WAIT_RESET, 8),
    SPEC(HLY_PART_MASK_RESET, 0xFFFFu),
    SPEC(HLY_MEM_PORTS, 2),
    SPEC(HLY_BW_CTRL(0), 0x0C0),
    SPEC(HLY_BW_CTRL(7), 0x0DC),
    SPEC(HLY_BW_CTRL_MODE_MASK, 0x00000003u),
    SPEC(HLY_BW_CTRL_RATE_MASK, 0x00003FFCu),
    SPEC(HLY_BW_CTRL_BURST_MASK, 0x03FF0000u),
    SPEC(HLY_BW_MODE_OFF, 0),
    SPEC(HLY_BW_MODE_SOFT, 1),
    SPEC(HLY_BW_MODE_HARD, 2),
    SPEC(HLY_BW_RATE_ONE_LINE, 4096),
    SPEC(HLY_BW_BURST_MAX, 1023),
    SPEC(HLY_MEM_RD_LINES_LO(1, 1), 0xC60),
    SPEC(HLY_MEM_WR_LINES_HI(7, 0), 0xDCC),
    SPEC(HLY_INT_ERR_DECERR, 1u << 0),
    SPEC(HLY_INT_ERR_STASH_PROTO, 1u << 11),
    SPEC(HLY_INT_COMMIT_DONE, 1u << 16),
    SPEC(HLY_INT_MAINT_DONE, 1u << 17),
    SPEC(HLY_INT_RING_WMARK, 1u << 18),
    SPEC(HLY_INT_REC_WMARK, 1u << 19),
    SPEC(HLY_INT_REC_WMARK1, 1u << 20),
    SPEC(HLY_INT_CAP_MISS, 1u << 21),
    SPEC(HLY_INT_CAP_LOCK, 1u << 22),
    SPEC(HLY_INT_ALL, 0x007F0FFFu),
    SPEC(HLY_ERR_SRC_STASH, 4),
    SPEC(HLY_ERR_SRC_REGS, 5),
    SPEC(HLY_ERR_SRC_MAINT, 6),
    SPEC(HLY_ERR_SRC_STASH1, 7),
    SPEC(HLY_ERR_SRC_SLICE(0), 8),
    SPEC(HLY_WIN_MODE_NORMAL, 0),
    SPEC(HLY_WIN_MODE_RING, 1),
    SPEC(HLY_WIN_MODE_BYPASS, 2),
    SPEC(HLY_RING_POLICY_BACKPRESSURE, 0),
    SPEC(HLY_RING_POLICY_OVERWRITE, 1),
    SPEC(HLY_RING_POLICY_DROP_NEWEST, 2),
    SPEC(HLY_RING_POLICY_CAPTURE, 3),
    SPEC(HLY_RING_CTRL_PORT_MASK, 0x00000008u),
    SPEC(HLY_RING_CTRL_INFLIGHT_MASK, 0x00010000u),
    SPEC(HLY_CAP(0), 0x300),
    SPEC(HLY_CAP(7) + HLY_CAP_MISSED, 0x3F4),
    SPEC(HLY_CAP_CTRL, 0x00),
    SPEC(HLY_CAP_POST, 0x04),
    SPEC(HLY_CAP_TRIGGER, 0x08),
    SPEC(HLY_CAP_FREE, 0x0C),
    SPEC(HLY_CAP_STATUS, 0x10),
    SPEC(HLY_CAP_MISSED, 0x14),
    SPEC(HLY_CAP_CTRL_LOG2_SEGS_MASK, 0x00000007u),
    SPEC(HLY_CAP_CTRL_RESET, 1),
    SPEC(HLY_CAP_LOG2_SEGS_MIN, 1),
    SPEC(HLY_CAP_LOG2_SEGS_MAX, 4),
    SPEC(HLY_CAP_POST_LINES_MASK, 0x00FFFFFFu),
    SPEC(HLY_CAP_TRIGGER_GO_MASK, 0x00000001u),
    SPEC(HLY_CAP_FREE_SEGS_MASK, 0x0000FFFFu),
    SPEC(HLY_CAP_STATUS_LOCKED_MASK, 0x0000FFFFu),
    SPEC(HLY_CAP_STATUS_ACTIVE_MASK, 0x000F0000u),
    SPEC(HLY_CAP_STATUS_RESERVED_MASK, 0x00F00000u),
    SPEC(HLY_CAP_STATUS_CLOSING_MASK, 0x0F000000u),
    SPEC(HLY_CAP_STATUS_STATE_MASK, 0x30000000u),
    SPEC(HLY_CAP_STATE_IDLE, 0),
    SPEC(HLY_CAP_STATE_ARMED, 1),
    SPEC(HLY_CAP_STATE_POST, 2),
    SPEC(HLY_CAP_STATE_CLOSING, 3),
    SPEC(HLY_CAP_SEG_LINES(1, 1), 8192),
    SPEC(HLY_CAP_SEG_LINES(255, 4), 261120),
    SPEC(HLY_CAP_POST_MAX(1, 4), 960),
    SPEC(HLY_STASH_PORTS, 2),
    SPEC(HLY_REC_CTRL(0), 0x500),
    SPEC(HLY_REC_WMARK(1), 0x534),
    SPEC(HLY_CHANNELS, 16),
    SPEC(HLY_CHANNEL(15), 0x6F0),
    SPEC(HLY_CH_CLASS_LO(7, 4), 0xBE0),
    SPEC(HLY_CH_CLASS_LO(8, 0), 0xE00),
    SPEC(HLY_CH_CLASS_HI(15, 4), 0xFE4),
    SPEC(HLY_LINES_PER_MB, 16384),
    SPEC(HLY_REC_WORD_SEQ, 0),
    SPEC(HLY_REC_WORD_INFO, 1),
    SPEC(HLY_REC_WORD_TIMESTAMP_LO, 2),
    SPEC(HLY_REC_WORD_DECLARED_LEN, 4),
    SPEC(HLY_REC_WORD_RECEIVED_LEN, 5),
    SPEC(HLY_REC_WORD_LOST, 6),
    SPEC(HLY_REC_WORD_RING_OFFSET, 7),
    SPEC(HLY_REC_WORD_CRC_RECEIVED, 8),
    SPEC(HLY_REC_WORD_CRC_COMPUTED, 9),
    SPEC(HLY_REC_WORD_CAPTURE, 10),
    SPEC(HLY_REC_CAPTURE_SEG_MASK, 0x0000000Fu),
    SPEC(HLY_REC_CAPTURE_TRIGGER_MASK, 0x00000100u),
    SPEC(HLY_REC_CAPTURE_END_MASK, 0x00000200u),
    SPEC(HLY_REC_INFO_CHANNEL_MASK, 0x0000000Fu),
    SPEC(HLY_REC_INFO_CLASS_MASK, 0x00000070u),
    SPEC(HLY_REC_INFO_DROP_MASK, 0x0000FF00u),
    SPEC(HLY_REC_INFO_RING_MASK, 0x00070000u),
    SPEC(HLY_CLASS_GOOD, 0),
    SPEC(HLY_CLASS_GAP, 1),
    SPEC(HLY_CLASS_LATE, 2),
    SPEC(HLY_CLASS_DUPLICATE, 3),
    SPEC(HLY_CLASS_CORRUPT, 4),
    SPEC(HLY_DROP_NONE, 0),
    SPEC(HLY_DROP_HEADER, 1),
    SPEC(HLY_DROP_PARTIAL_BEAT, 2),
    SPEC(HLY_DROP_TRUNCATED, 3),
    SPEC(HLY_DROP_OVERLONG, 4),
    SPEC(HLY_DROP_CRC, 5),
    SPEC(HLY_DROP_LATE, 6),
    SPEC(HLY_DROP_DUPLICATE, 7),
    SPEC(HLY_DROP_NO_RING, 8),
    SPEC(HLY_DROP_NO_WINDOW, 9),
    SPEC(HLY_DROP_RING_FULL, 10),
    SPEC(HLY_MAINT_OP_CLEAN, 1),
    SPEC(HLY_MAINT_OP_INVALIDATE, 2),
    SPEC(HLY_MAINT_OP_CLEAN_INVALIDATE, 3),
    SPEC(HLY_MAINT_SCOPE_RANGE, 0),
    SPEC(HLY_MAINT_SCOPE_PARTITION, 1),
    SPEC(HLY_MAINT_SCOPE_ALL, 2),
};

// ============================================================================
// DPI
// ============================================================================

int hly_regs_map_build(int slices, int sets) {
  build(slices, sets);
  return entries;
}

void hly_regs_map_entry(int index, int *addr, int *kind, int *mask, int *reset, int *write_only,
                        int *keep) {
  const entry_t *e = &table[index];
  *addr = (int)e->addr;
  *kind = e->kind;
  *mask = (int)e->mask;
  *reset = (int)e->reset;
  *write_only = (int)e->write_only;
  *keep = (int)e->keep;
}

const char *hly_regs_map_name(int index) { return table[index].name; }

// Constants of the header that differ from the specification, each printed
int hly_regs_header_check(void) {
  int wrong = 0;
  for (size_t i = 0; i < sizeof(constants) / sizeof(constants[0]); i++) {
    if (constants[i].header != constants[i].spec) {
      printf("regs_header: %s is 0x%08x in the header, 0x%08x in the specification\n",
             constants[i].name, constants[i].header, constants[i].spec);
      wrong++;
    }
  }
  return wrong;
}

#ifdef __cplusplus
}
#endif
