// ============================================================================
// hly_regs_pkg.sv : register map and register unit settings
// ============================================================================

package hly_regs_pkg;

  import hly_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PTR_OFF_W = 24;
  localparam int unsigned RING_SIZE_W = 8;
  localparam int unsigned LINES_MB_W = 14;
  localparam int unsigned CLASSES = 5;
  localparam int unsigned COUNT_W = 64;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned ERR_COUNT_W = 31;

  localparam logic [31:0] ID_VALUE = 32'h484C_5901;

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Word offsets inside a window, ring, record ring, channel and maintenance block
  localparam logic [1:0] WIN_CTRL = 2'd0;
  localparam logic [1:0] WIN_BASE = 2'd1;
  localparam logic [1:0] WIN_LIMIT = 2'd2;
  localparam logic [1:0] WIN_REMAP = 2'd3;

  localparam logic [2:0] RING_CTRL = 3'd0;
  localparam logic [2:0] RING_BASE = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_PROD = 3'd3;
  localparam logic [2:0] RING_CONS = 3'd4;
  localparam logic [2:0] RING_WMARK = 3'd5;
  localparam logic [2:0] RING_LOSS_LO = 3'd6;
  localparam logic [2:0] RING_LOSS_HI = 3'd7;

  localparam logic [1:0] CH_CTRL = 2'd0;
  localparam logic [1:0] CH_START_SEQ = 2'd1;
  localparam logic [1:0] CH_EXPECT = 2'd2;

  localparam logic [2:0] MAINT_CMD = 3'd0;
  localparam logic [2:0] MAINT_START_LO = 3'd1;
  localparam logic [2:0] MAINT_START_HI = 3'd2;
  localparam logic [2:0] MAINT_END_LO = 3'd3;
  localparam logic [2:0] MAINT_END_HI = 3'd4;
  localparam logic [2:0] MAINT_STATUS = 3'd5;
  localparam logic [2:0] MAINT_KEPT = 3'd6;

  // Implemented interrupt cause bits
  localparam logic [31:0] INT_MASK = ((32'd1 << ERR_CAUSES) - 32'd1) | (32'hF << INT_COMMIT_DONE);

  // ==========================================================================
  // Ring pointers
  // ==========================================================================

  // Line (or record) offset with the wrap bit, as in RING_PROD and RING_CONS
  typedef struct packed {
    logic                 wrap;
    logic [PTR_OFF_W-1:0] off;
  } hly_ring_ptr_t;

  // Entries in a ring of size_mb MiB (lines and records are both 64 bytes)
  function automatic logic [PTR_OFF_W-1:0] ring_entries(logic [RING_SIZE_W-1:0] size_mb);
    return PTR_OFF_W'({size_mb, {LINES_MB_W{1'b0}}});
  endfunction

  // Distance from one pointer forward to another, in entries
  function automatic logic [PTR_OFF_W:0] ring_distance(hly_ring_ptr_t from, hly_ring_ptr_t to,
                                                       logic [PTR_OFF_W-1:0] entries);
    if (from.wrap == to.wrap) begin
      return {1'b0, to.off} - {1'b0, from.off};
    end
    return {1'b0, entries} - {1'b0, from.off} + {1'b0, to.off};
  endfunction

  // ==========================================================================
  // Settings and status of the stash, ring, maintenance and event units
  // ==========================================================================

  // The ring manager clears its producer pointer when en rises
  typedef struct packed {
    logic                   en;
    logic [1:0]             policy;
    logic [CHANNELS-1:0]    channel_map;
    mb_t                    base;
    logic [RING_SIZE_W-1:0] size;
    hly_ring_ptr_t          cons;
    logic [PTR_OFF_W-1:0]   wmark;
  } hly_ring_cfg_t;

  typedef struct packed {
    logic                   en;
    part_t                  part;
    mb_t                    base;
    logic [RING_SIZE_W-1:0] size;
    hly_ring_ptr_t          cons;
    logic [PTR_OFF_W-1:0]   wmark;
  } hly_rec_cfg_t;

  // resync is a one-cycle pulse
  typedef struct packed {
    logic             en;
    logic             resync;
    logic [SEQ_W-1:0] start_seq;
  } hly_chan_cfg_t;

  typedef enum logic [1:0] {
    MAINT_OP_NONE      = 2'd0,
    MAINT_OP_CLEAN     = 2'd1,
    MAINT_OP_INVAL     = 2'd2,
    MAINT_OP_CLEAN_INV = 2'd3
  } hly_maint_op_e;

  typedef enum logic [1:0] {
    MAINT_SCOPE_RANGE = 2'd0,
    MAINT_SCOPE_PART  = 2'd1,
    MAINT_SCOPE_ALL   = 2'd2,
    MAINT_SCOPE_RSVD  = 2'd3
  } hly_maint_scope_e;

  // start is a one-cycle pulse, and the engine raises busy from the next cycle
  typedef struct packed {
    logic             start;
    hly_maint_op_e    op;
    hly_maint_scope_e scope;
    part_t            part;
    la_t              first;
    la_t              last;
  } hly_maint_cmd_t;

  // Snapshot of one partition's counters
  typedef struct packed {
    logic [COUNT_W-1:0] occ;
    logic [COUNT_W-1:0] hit;
    logic [COUNT_W-1:0] miss;
  } hly_part_count_t;

endpackage
