// ============================================================================
// hly_slice_pipe_pkg.sv : slice pipeline types and commands
// ============================================================================

package hly_slice_pipe_pkg;

  import hly_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PEND_W = $clog2(PEND_ENTRIES);
  localparam int unsigned GEN_MSHRS = MSHRS - HOST_RD_MSHRS;
  localparam int unsigned RSP_DEPTH = 8;
  localparam int unsigned FIX_DEPTH = 8;
  localparam int unsigned FIX_W = $clog2(FIX_DEPTH + 1);
  localparam int unsigned WALK_SLOTS = 4;
  localparam int unsigned WALK_SLOT_W = 2;
  localparam int unsigned WINDOW_ENTRIES = 4;
  localparam int unsigned WINDOW_SLOT_W = 2;

  // Stages from the issue cycle
  localparam int unsigned ST_DECIDE = 3;
  localparam int unsigned ST_WRITE = 4;
  localparam int unsigned ST_BUF_RD = 5;
  localparam int unsigned ST_TAG_WR = 5;
  localparam int unsigned ST_RSP = 7;
  localparam int unsigned ST_DATA_WR = 8;
  localparam int unsigned ST_LAST = 8;

  typedef logic [MSHR_W-1:0] mshr_id_t;
  typedef logic [PEND_W-1:0] pend_id_t;
  typedef logic [WBB_W-1:0] wbb_id_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [MSHRS-1:0] mshr_vec_t;
  typedef logic [PEND_ENTRIES-1:0] pend_vec_t;
  typedef logic [WBB_ENTRIES-1:0] wbb_vec_t;
  typedef logic [WALK_SLOT_W-1:0] walk_slot_t;
  typedef logic [WINDOW_ENTRIES-1:0] window_vec_t;
  typedef logic [WINDOW_SLOT_W-1:0] window_slot_t;

  // ==========================================================================
  // Ops in the pipeline
  // ==========================================================================

  typedef enum logic [2:0] {
    KIND_LOOKUP = 3'd0,
    KIND_FILL   = 3'd1,
    KIND_FIX    = 3'd2,
    KIND_SCRUB  = 3'd3,
    KIND_WALK   = 3'd4
  } op_kind_e;

  // Request without its line payload
  typedef struct packed {
    src_t    src;
    tag_t    tag;
    hly_op_e op;
    part_t   part;
    logic    nt;
    logic    iso;
    logic    full;
  } req_hdr_t;

  typedef struct packed {
    mask_t mask;
    line_t data;
  } payload_t;

  // Issue window entry, its payload held in a slot
  typedef struct packed {
    la_t      la;
    req_hdr_t hdr;
  } window_cmd_t;

  typedef struct packed {
    logic       valid;
    op_kind_e   kind;
    logic       replay;
    logic       stash;
    logic       host_pool;
    logic       rsv_mshr;
    logic       rsv_pend;
    logic       rsv_wbb;
    logic       rsv_rsp;
    logic       tag_rd;
    logic       tag_wr;
    logic       data_early;
    logic       data_late;
    logic       ovl;
    mshr_id_t   mshr;
    pend_id_t   pend;
    way_t       way;
    walk_slot_t walk_slot;
    la_t        la;
    req_hdr_t   hdr;
  } op_t;

  // ==========================================================================
  // Commands from the decide stage
  // ==========================================================================

  // MSHR update, write stage
  typedef struct packed {
    logic     alloc;
    logic     arm;
    logic     park;
    logic     pop;
    logic     keep;
    logic     fill_done;
    logic     stop_fill;
    logic     install;
    logic     prim_valid;
    logic     ovl;
    pend_id_t ovl_id;
    req_hdr_t prim;
    la_t      la;
    way_t     way;
    mshr_id_t id;
    pend_id_t pend;
  } mshr_cmd_t;

  // Buffer put, response stage
  typedef struct packed {
    logic    valid;
    logic    merge;
    wbb_id_t target;
    logic    older_valid;
    wbb_id_t older;
    la_t     la;
    mask_t   mask;
    part_t   part;
    logic    iso;
  } wbb_put_t;

  // Queued correction write
  typedef struct packed {
    logic tag_fix;
    logic data_fix;
    logic poison;
    way_t way;
    la_t  la;
  } fix_t;

  // Walker visit outcome
  typedef struct packed {
    logic           valid;
    walk_slot_t     slot;
    way_mask_t      mask;
    logic [WAY_W:0] kept;
  } walk_res_t;

  // ==========================================================================
  // Decisions carried down the pipeline
  // ==========================================================================

  typedef enum logic [1:0] {
    RSP_NONE = 2'd0,
    RSP_RAM  = 2'd1,
    RSP_FB   = 2'd2,
    RSP_WBB  = 2'd3
  } rsp_src_e;

  typedef enum logic [1:0] {
    WR_PAY   = 2'd0,
    WR_MERGE = 2'd1,
    WR_FB    = 2'd2
  } wr_src_e;

  // Outcome of the decide stage
  typedef struct packed {
    way_t           way;
    logic           tag_wr;
    logic           st_wr;
    logic           data_rd;
    logic           data_wr;
    wr_src_e        wr_src;
    logic           evict;
    la_t            victim_la;
    part_t          victim_part;
    logic           put_req;
    logic           fb_rd;
    logic           wbb_load;
    logic           wbb_older;
    wbb_id_t        wbb_id;
    logic           ovl_park;
    logic           rsp;
    rsp_src_e       rsp_src;
    logic           rsp_err;
    logic           poisoned;
    logic           ecc_chk;
    logic           err_tag;
    logic           fix_tag;
    logic           fixable;
    logic           ecc_corr;
    logic           err_victim;
    wbb_vec_t       wmatch;
    hly_slice_evt_t evt;
  } dec_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic is_read_op(hly_op_e op);
    return (op == OP_READ) || (op == OP_CONSUME) || (op == OP_BYP_READ);
  endfunction

  function automatic logic is_write_op(hly_op_e op);
    return (op == OP_WRITE) || (op == OP_BYP_WRITE);
  endfunction

  // Byte mask to bit mask
  function automatic line_t bit_mask(mask_t mask);
    line_t bits;
    for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
      bits[byte_idx*8+:8] = {8{mask[byte_idx]}};
    end
    return bits;
  endfunction

endpackage
