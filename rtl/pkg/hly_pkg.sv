// ============================================================================
// hly_pkg.sv : shared types, sizes and request formats
// ============================================================================

package hly_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned PA_W = 40;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned LA_W = PA_W - LINE_OFF_W;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned MASK_W = LINE_W / 8;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned MB_W = 20;

  // Named configurations
  localparam int unsigned FULL_SLICES = 8;
  localparam int unsigned FULL_SETS = 512;
  localparam int unsigned TEST_SLICES = 8;
  localparam int unsigned TEST_SETS = 64;
  localparam int unsigned LAYOUT_SLICES = 2;
  localparam int unsigned LAYOUT_SETS = 64;

  // Request sources, stash port p is source SRC_STASH + p
  localparam int unsigned HOSTS = 4;
  localparam int unsigned STASH_PORTS = 2;
  localparam int unsigned SOURCES = HOSTS + STASH_PORTS;
  localparam int unsigned SRC_W = 3;
  localparam int unsigned SRC_STASH = 4;
  localparam int unsigned TAG_W = 8;

  // Windows, partitions, rings, channels
  localparam int unsigned WINDOWS = 16;
  localparam int unsigned WIN_W = 4;
  localparam int unsigned PARTS = 8;
  localparam int unsigned PART_W = 3;
  localparam int unsigned RINGS = 8;
  localparam int unsigned RING_W = 3;
  localparam int unsigned PORT_CHANNELS = 8;
  localparam int unsigned PORT_CHAN_W = 3;
  localparam int unsigned CHANNELS = STASH_PORTS * PORT_CHANNELS;
  localparam int unsigned CHAN_W = 4;

  // Host ports
  localparam int unsigned HOST_DATA_W = 256;
  localparam int unsigned HOST_STRB_W = HOST_DATA_W / 8;
  localparam int unsigned HOST_ID_W = 6;
  localparam int unsigned HOST_USER_W = 2;
  localparam int unsigned HOST_TXNS = 64;
  localparam int unsigned ROB_LINES = 64;

  // Stash port
  localparam int unsigned STASH_DATA_W = 512;
  localparam int unsigned STASH_KEEP_W = STASH_DATA_W / 8;
  localparam int unsigned STASH_USER_W = 160;

  // Memory ports
  localparam int unsigned MEM_PORTS = 2;
  localparam int unsigned MEM_DATA_W = 512;
  localparam int unsigned MEM_STRB_W = MEM_DATA_W / 8;
  localparam int unsigned MEM_ID_W = 7;
  localparam int unsigned MEM_FILL_IDS = 64;
  localparam int unsigned MEM_WR_IDS = 64;
  localparam int unsigned UNC_STREAMS = 2;

  // Slice resources
  localparam int unsigned MSHRS = 32;
  localparam int unsigned MSHR_W = 5;
  localparam int unsigned HOST_RD_MSHRS = 8;
  localparam int unsigned PEND_ENTRIES = 16;
  localparam int unsigned WBB_ENTRIES = 16;
  localparam int unsigned WBB_W = 4;
  localparam int unsigned RRPV_W = 2;

  // Register settings
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_PROT_W = 3;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned COALESCE_W = 8;
  localparam int unsigned SCRUB_W = 24;

  // AXI4 fields
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned UNC_LEN_W = LINE_OFF_W;  // one byte a beat

  // Data array ECC words
  localparam int unsigned DATA_WORD_W = 64;
  localparam int unsigned DATA_WORDS = LINE_W / DATA_WORD_W;

  // Error sources
  localparam int unsigned ERR_SRC_W = 4;
  localparam int unsigned ERR_SRC_STASH = 4;
  localparam int unsigned ERR_SRC_REGS = 5;
  localparam int unsigned ERR_SRC_MAINT = 6;
  localparam int unsigned ERR_SRC_STASH1 = 7;
  localparam int unsigned ERR_SRC_SLICE = 8;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [PA_W-1:0] pa_t;
  typedef logic [LA_W-1:0] la_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [MASK_W-1:0] mask_t;
  typedef logic [SRC_W-1:0] src_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [WIN_W-1:0] win_idx_t;
  typedef logic [MB_W-1:0] mb_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef logic [AXI_LEN_W-1:0] axi_len_t;
  typedef logic [AXI_SIZE_W-1:0] axi_size_t;
  typedef logic [AXI_BURST_W-1:0] axi_burst_t;
  typedef logic [AXI_RESP_W-1:0] axi_resp_t;
  typedef logic [UNC_LEN_W-1:0] unc_len_t;

  // ==========================================================================
  // Windows
  // ==========================================================================

  typedef enum logic [1:0] {
    MODE_NORMAL = 2'd0,
    MODE_RING   = 2'd1,
    MODE_BYPASS = 2'd2,
    MODE_RSVD   = 2'd3
  } hly_mode_e;

  typedef enum logic [1:0] {
    POLICY_BACKPRESSURE = 2'd0,
    POLICY_OVERWRITE    = 2'd1,
    POLICY_DROP_NEWEST  = 2'd2,
    POLICY_CAPTURE      = 2'd3
  } hly_policy_e;

  // AxUSER non-temporal hint
  typedef enum logic [1:0] {
    HINT_DEFAULT     = 2'd0,
    HINT_TEMPORAL    = 2'd1,
    HINT_NONTEMPORAL = 2'd2
  } hly_hint_e;

  typedef struct packed {
    logic      en;
    logic      cacheable;
    hly_mode_e mode;
    logic      iso;
    part_t     part;
    ring_t     ring;
    logic      nt;
    logic      discard;
    mb_t       base;
    mb_t       limit;
    mb_t       remap;
  } hly_win_t;

  typedef hly_win_t [WINDOWS-1:0] hly_win_table_t;

  // Address range of a window, all that is read of the shadow table
  typedef struct packed {
    logic en;
    mb_t  base;
    mb_t  limit;
  } hly_win_range_t;

  typedef hly_win_range_t [WINDOWS-1:0] hly_shadow_t;

  // Result of one window decode
  typedef struct packed {
    logic     hit;
    win_idx_t idx;
    hly_win_t win;
    pa_t      pa;
  } hly_decode_t;

  // ==========================================================================
  // Memory bandwidth regulation
  // ==========================================================================

  localparam int unsigned BW_RATE_W = 12;  // refill in 1/4096 line per cycle
  localparam int unsigned BW_BURST_W = 10;  // bucket size in lines
  localparam int unsigned BW_FRAC_W = 12;
  localparam int unsigned BW_OVERSHOOT = 24;  // lines, bound of section 17.3
  localparam int unsigned BW_COUNT_W = 24;  // sign, 11 integer and 12 fraction bits
  localparam int unsigned BW_WR_CHARGE_W = 2;  // up to two write charges a cycle
  localparam int unsigned HOLD_CAP = 4;
  localparam int unsigned STASH_WAIT = 8;  // cycles before a stash entry outranks fills

  typedef enum logic [1:0] {
    BW_OFF  = 2'd0,
    BW_SOFT = 2'd1,
    BW_HARD = 2'd2,
    BW_RSVD = 2'd3
  } hly_bw_mode_e;

  typedef struct packed {
    hly_bw_mode_e            mode;
    logic [BW_RATE_W-1:0]    rate;
    logic [BW_BURST_W-1:0]   burst;
  } hly_bw_cfg_t;

  typedef logic signed [BW_COUNT_W-1:0] bw_count_t;

  // Regulator state per partition
  typedef struct packed {
    logic [PARTS-1:0] rd_hold;
    logic [PARTS-1:0] rd_low;
    logic [PARTS-1:0] wr_low;
  } hly_bw_vec_t;

  // Lines charged per port cycle
  typedef struct packed {
    logic [PARTS-1:0]                     rd;
    logic [PARTS-1:0][BW_WR_CHARGE_W-1:0] wr;
  } hly_bw_evt_t;

  // ==========================================================================
  // Run-time settings from the registers
  // ==========================================================================

  typedef struct packed {
    hly_bw_cfg_t [PARTS-1:0] bw;
    way_mask_t [PARTS-1:0] part_mask;
    logic [RINGS-1:0]      ring_overwrite;
    age_t                  age_limit;
    logic [COALESCE_W-1:0] coalesce_wait;
    logic [SCRUB_W-1:0]    scrub_interval;
  } hly_cfg_t;

  // Settings read by a slice
  typedef struct packed {
    way_mask_t [PARTS-1:0] part_mask;
    age_t                  age_limit;
    logic [SCRUB_W-1:0]    scrub_interval;
  } hly_slice_cfg_t;

  // Settings read by a memory port
  typedef struct packed {
    hly_bw_cfg_t [PARTS-1:0] bw;
    age_t                    age_limit;
    logic [COALESCE_W-1:0]   coalesce_wait;
  } hly_mem_cfg_t;

  // ==========================================================================
  // Line requests and responses
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_READ      = 3'd0,
    OP_WRITE     = 3'd1,
    OP_CONSUME   = 3'd2,
    OP_BYP_READ  = 3'd3,
    OP_BYP_WRITE = 3'd4
  } hly_op_e;

  typedef struct packed {
    src_t    src;
    tag_t    tag;
    hly_op_e op;
    la_t     la;
    mask_t   mask;
    line_t   data;
    part_t   part;
    logic    nt;
    logic    iso;
  } hly_req_t;

  typedef struct packed {
    src_t  src;
    tag_t  tag;
    line_t data;
    logic  err;
  } hly_rsp_t;

  // Response routed to the stash, which carries no data
  typedef struct packed {
    src_t src;
    tag_t tag;
    logic err;
  } hly_ack_t;

  // ==========================================================================
  // Slice to memory port
  // ==========================================================================

  typedef struct packed {
    la_t               la;
    logic [MSHR_W-1:0] id;
    part_t             part;
    logic              iso;
  } hly_mem_rd_t;

  typedef struct packed {
    logic [MSHR_W-1:0] id;
    line_t             data;
    logic              err;
  } hly_fill_t;

  typedef struct packed {
    la_t              la;
    logic [WBB_W-1:0] id;
    line_t            data;
    mask_t            mask;
    part_t            part;
    logic             iso;
  } hly_mem_wr_t;

  typedef struct packed {
    logic [WBB_W-1:0] id;
    logic             err;
  } hly_wr_ack_t;

  // ==========================================================================
  // Host uncached stream
  // ==========================================================================

  typedef struct packed {
    logic      write;
    pa_t       addr;
    axi_size_t size;
    unc_len_t  len;
    tag_t      tag;
    line_t     data;
    mask_t     strb;
    part_t     part;
    logic      iso;
  } hly_unc_req_t;

  typedef struct packed {
    logic      write;
    tag_t      tag;
    line_t     data;
    axi_resp_t resp;
  } hly_unc_rsp_t;

  // ==========================================================================
  // Errors and events
  // ==========================================================================

  typedef enum logic [4:0] {
    ERR_DECERR       = 5'd0,
    ERR_BURST        = 5'd1,
    ERR_WLAST        = 5'd2,
    ERR_MEM_RD       = 5'd3,
    ERR_MEM_WR       = 5'd4,
    ERR_ECC_CORR     = 5'd5,
    ERR_ECC_UNCORR   = 5'd6,
    ERR_TAG_UNCORR   = 5'd7,
    ERR_POISON_READ  = 5'd8,
    ERR_STASH_NOWIN  = 5'd9,
    ERR_CONS_REFUSED = 5'd10,
    ERR_STASH_PROTO  = 5'd11
  } hly_err_cause_e;

  localparam int unsigned ERR_CAUSES = 12;

  // Interrupt-only cause bits
  localparam int unsigned INT_COMMIT_DONE = 16;
  localparam int unsigned INT_MAINT_DONE = 17;
  localparam int unsigned INT_RING_WMARK = 18;
  localparam int unsigned INT_REC_WMARK = 19;
  localparam int unsigned INT_REC_WMARK1 = 20;
  localparam int unsigned INT_CAP_MISS = 21;
  localparam int unsigned INT_CAP_LOCK = 22;
  localparam int unsigned INT_CAUSES = 23;

  typedef struct packed {
    hly_err_cause_e       cause;
    logic [ERR_SRC_W-1:0] src;
    pa_t                  addr;
  } hly_err_t;

  // Lost lines per partition
  localparam int unsigned LOST_W = $clog2(WAYS + 1);
  typedef logic [LOST_W-1:0] lost_count_t;

  typedef struct packed {
    logic hit;
    logic miss;
    logic fill;
    logic evict;
    logic consume;
    logic inval;
    part_t part;
    part_t fill_part;
    part_t evict_part;
    lost_count_t [PARTS-1:0] lost;
  } hly_slice_evt_t;

  // ==========================================================================
  // Stash header on TUSER
  // ==========================================================================

  localparam int unsigned HDR_RSVD_W = 16;
  localparam int unsigned HDR_LEN_W = 13;
  localparam int unsigned HDR_CRC_W = 32;
  localparam int unsigned HDR_TIME_W = 64;
  localparam int unsigned SEQ_BITS = 32;

  typedef struct packed {
    logic [HDR_RSVD_W-1:0] rsvd;
    logic [PORT_CHAN_W-1:0] channel;
    logic [HDR_LEN_W-1:0]  length;
    logic [HDR_CRC_W-1:0]  crc;
    logic [HDR_TIME_W-1:0] timestamp;
    logic [SEQ_BITS-1:0]   seq;
  } hly_stash_hdr_t;

  // ==========================================================================
  // Stash ingress
  // ==========================================================================

  localparam int unsigned STAGE_LINES = 256;
  localparam int unsigned STAGE_W = 8;
  localparam int unsigned STAGE_BANKS = 4;
  localparam int unsigned STAGE_RD_LAT = 2;
  localparam int unsigned BURST_LINES = 64;
  localparam int unsigned BURST_LINES_W = 7;
  localparam int unsigned BEATS_W = 16;
  localparam int unsigned STASH_SLOTS = 32;
  localparam int unsigned STASH_SLOT_W = 5;
  localparam int unsigned RING_OFF_W = 24;

  typedef logic [STAGE_W-1:0] stage_idx_t;
  typedef logic [BURST_LINES_W-1:0] burst_lines_t;
  typedef logic [RING_OFF_W-1:0] ring_off_t;

  typedef enum logic [2:0] {
    CLASS_GOOD    = 3'd0,
    CLASS_GAP     = 3'd1,
    CLASS_LATE    = 3'd2,
    CLASS_DUP     = 3'd3,
    CLASS_CORRUPT = 3'd4
  } hly_class_e;

  typedef enum logic [3:0] {
    DROP_NONE     = 4'd0,
    DROP_HEADER   = 4'd1,
    DROP_PARTIAL  = 4'd2,
    DROP_TRUNC    = 4'd3,
    DROP_OVERLONG = 4'd4,
    DROP_CRC      = 4'd5,
    DROP_LATE     = 4'd6,
    DROP_DUP      = 4'd7,
    DROP_NO_RING  = 4'd8,
    DROP_NO_WIN   = 4'd9,
    DROP_FULL     = 4'd10
  } hly_drop_e;

  // Closed burst with its CRC
  typedef struct packed {
    hly_stash_hdr_t       hdr;
    logic [BEATS_W-1:0]   beats;
    stage_idx_t           first;
    burst_lines_t         lines;
    hly_drop_e            fault;
    logic [HDR_CRC_W-1:0] crc_calc;
  } hly_burst_t;

  // Tracker input and result
  typedef struct packed {
    logic [PORT_CHAN_W-1:0] channel;
    logic [SEQ_BITS-1:0]    seq;
    hly_drop_e           fault;
  } hly_track_req_t;

  typedef struct packed {
    hly_class_e          cls;
    hly_drop_e           drop;
    logic [SEQ_BITS-1:0] lost;
  } hly_track_res_t;

  // ==========================================================================
  // Trigger capture
  // ==========================================================================

  localparam int unsigned SEGS = 16;
  localparam int unsigned SEG_W = 4;
  localparam int unsigned LOG2_SEGS_W = 3;
  localparam int unsigned LOG2_SEGS_MIN = 1;
  localparam int unsigned LOG2_SEGS_MAX = 4;
  localparam int unsigned CAP_MISSED_W = 32;

  typedef logic [SEG_W-1:0] seg_t;
  typedef logic [SEGS-1:0] seg_mask_t;
  typedef logic [LOG2_SEGS_W-1:0] log2_segs_t;

  // Trigger state as CAP_STATUS.STATE reads it
  typedef enum logic [1:0] {
    CAP_IDLE    = 2'd0,
    CAP_ARMED   = 2'd1,
    CAP_POST    = 2'd2,
    CAP_CLOSING = 2'd3
  } hly_cap_state_e;

  // CAP_POST never exceeds segment lines minus BURST_LINES
  typedef struct packed {
    log2_segs_t log2_segs;
    ring_off_t  post;
  } hly_cap_cfg_t;

  localparam hly_cap_cfg_t CAP_CFG_RESET = '{log2_segs: log2_segs_t'(1), post: '0};

  // reserved and closing read 0 outside the states that hold them
  typedef struct packed {
    hly_cap_state_e state;
    seg_t           active;
    seg_t           reserved;
    seg_t           closing;
    seg_mask_t      locked;
  } hly_cap_status_t;

  // ==========================================================================
  // Ring decision and retirement
  // ==========================================================================

  typedef struct packed {
    logic                   store;
    logic [PORT_CHAN_W-1:0] channel;
    burst_lines_t           lines;
  } hly_space_req_t;

  // A stored burst's lines wrap inside its segment, which is the whole ring
  // outside the capture policy
  typedef struct packed {
    hly_drop_e drop;
    ring_t     ring;
    logic      epoch;
    win_idx_t  win;
    logic      iso;
    logic      nt;
    part_t     part;
    ring_off_t off;
    ring_off_t entries;
    la_t       ring_la;
    la_t       rec_la;
    part_t     rec_part;
    seg_t      seg;
    ring_off_t seg_base;
    logic      trig_burst;
    logic      end_burst;
  } hly_space_gnt_t;

  // Oldest burst's retirement
  typedef struct packed {
    logic         stored;
    ring_t        ring;
    logic         epoch;
    win_idx_t     win;
    burst_lines_t lines;
    seg_t         seg;
    logic         end_burst;
  } hly_retire_t;

  // ==========================================================================
  // Maintenance walk
  // ==========================================================================

  typedef enum logic [1:0] {
    WALK_NONE      = 2'd0,
    WALK_CLEAN     = 2'd1,
    WALK_INVAL     = 2'd2,
    WALK_CLEAN_INV = 2'd3
  } hly_walk_op_e;

  typedef enum logic [1:0] {
    WALK_RANGE = 2'd0,
    WALK_PART  = 2'd1,
    WALK_ALL   = 2'd2
  } hly_walk_scope_e;

  typedef struct packed {
    hly_walk_op_e    op;
    hly_walk_scope_e scope;
    part_t           part;
    la_t             first;
    la_t             last;
  } hly_walk_cmd_t;

  localparam int unsigned WALK_KEPT_W = 16;

  // ==========================================================================
  // Address helpers
  // ==========================================================================

  // Slice index of a line
  function automatic logic [7:0] slice_of(la_t la, int unsigned sb, int unsigned xb);
    logic [7:0] fold;
    logic [7:0] low;
    fold = '0;
    low  = '0;
    for (int unsigned bit_idx = sb + xb; bit_idx < LA_W; bit_idx++) begin
      if (sb != 0) begin
        fold[(bit_idx-sb-xb)%sb] ^= la[bit_idx];
      end
    end
    for (int unsigned bit_idx = 0; bit_idx < sb; bit_idx++) begin
      low[bit_idx] = la[bit_idx];
    end
    return low ^ fold;
  endfunction

  // Stash class sources
  function automatic logic is_stash_src(src_t src);
    return (src >= src_t'(SRC_STASH)) && (src < src_t'(SRC_STASH + STASH_PORTS));
  endfunction

  // ==========================================================================
  // Unit views of shared state
  // ==========================================================================

  function automatic hly_shadow_t shadow_of(hly_win_table_t table_in);
    hly_shadow_t ranges;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      ranges[w].en    = table_in[w].en;
      ranges[w].base  = table_in[w].base;
      ranges[w].limit = table_in[w].limit;
    end
    return ranges;
  endfunction

  // Fields that a range does not hold read as zero
  function automatic hly_win_table_t shadow_table(hly_shadow_t ranges);
    hly_win_table_t table_out;
    table_out = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      table_out[w].en    = ranges[w].en;
      table_out[w].base  = ranges[w].base;
      table_out[w].limit = ranges[w].limit;
    end
    return table_out;
  endfunction

  function automatic hly_slice_cfg_t slice_cfg(hly_cfg_t cfg);
    hly_slice_cfg_t view;
    view.part_mask      = cfg.part_mask;
    view.age_limit      = cfg.age_limit;
    view.scrub_interval = cfg.scrub_interval;
    return view;
  endfunction

  function automatic hly_mem_cfg_t mem_cfg(hly_cfg_t cfg);
    hly_mem_cfg_t view;
    view.bw            = cfg.bw;
    view.age_limit     = cfg.age_limit;
    view.coalesce_wait = cfg.coalesce_wait;
    return view;
  endfunction

  function automatic hly_ack_t ack_of(hly_rsp_t rsp);
    hly_ack_t view;
    view.src = rsp.src;
    view.tag = rsp.tag;
    view.err = rsp.err;
    return view;
  endfunction

endpackage
