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

  localparam age_t AGE_LIMIT_RESET = age_t'(64);
  localparam logic [COALESCE_W-1:0] COALESCE_WAIT_RESET = COALESCE_W'(8);

  localparam logic [31:0] ID_VALUE = 32'h484C_5901;

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Word offsets inside each block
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

  // The capture words carry a suffix, because hly_pkg names the trigger
  // states CAP_IDLE to CAP_CLOSING
  localparam logic [2:0] CAP_CTRL_WORD = 3'd0;
  localparam logic [2:0] CAP_POST_WORD = 3'd1;
  localparam logic [2:0] CAP_TRIGGER_WORD = 3'd2;
  localparam logic [2:0] CAP_FREE_WORD = 3'd3;
  localparam logic [2:0] CAP_STATUS_WORD = 3'd4;
  localparam logic [2:0] CAP_MISSED_WORD = 3'd5;

  localparam logic [2:0] REC_CTRL = 3'd0;
  localparam logic [2:0] REC_BASE = 3'd1;
  localparam logic [2:0] REC_SIZE = 3'd2;
  localparam logic [2:0] REC_PROD = 3'd3;
  localparam logic [2:0] REC_CONS = 3'd4;
  localparam logic [2:0] REC_WMARK = 3'd5;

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

  // ==========================================================================
  // Ring pointers
  // ==========================================================================

  typedef logic [RING_SIZE_W-1:0] ring_size_t;
  typedef logic [PTR_OFF_W-1:0] ptr_off_t;

  // Line (or record) offset with the wrap bit, as in RING_PROD and RING_CONS
  typedef struct packed {
    logic                 wrap;
    logic [PTR_OFF_W-1:0] off;
  } hly_ring_ptr_t;

  // Entries in a ring of size_mb MiB (lines and records are both 64 bytes)
  function automatic logic [PTR_OFF_W-1:0] ring_entries(logic [RING_SIZE_W-1:0] size_mb);
    return PTR_OFF_W'({size_mb, {LINES_MB_W{1'b0}}});
  endfunction

  // Forward pointer distance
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
    logic                     en;
    hly_policy_e              policy;
    logic                     port;
    logic [PORT_CHANNELS-1:0] channel_map;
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

  // Record ring settings read by the ring manager
  typedef struct packed {
    logic                   en;
    part_t                  part;
    mb_t                    base;
    logic [RING_SIZE_W-1:0] size;
    hly_ring_ptr_t          cons;
  } hly_rec_ring_t;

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

  // Snapshot of one partition's memory lines at one port
  typedef struct packed {
    logic [COUNT_W-1:0] rd;
    logic [COUNT_W-1:0] wr;
  } hly_mem_count_t;

  // Snapshot of one partition's counters
  typedef struct packed {
    logic [COUNT_W-1:0] occ;
    logic [COUNT_W-1:0] hit;
    logic [COUNT_W-1:0] miss;
  } hly_part_count_t;

  // ==========================================================================
  // Register layouts
  // ==========================================================================

  typedef logic [APB_DATA_W-1:0] reg_word_t;

  // Line address as MAINT_*_LO (address 31:6) and MAINT_*_HI (address 39:32)
  localparam int unsigned LA_LOW_W = APB_DATA_W - LINE_OFF_W;
  localparam int unsigned LA_HIGH_W = LA_W - LA_LOW_W;

  typedef struct packed {
    logic [LA_HIGH_W-1:0] high;
    logic [LA_LOW_W-1:0]  low;
  } la_words_t;

  // Byte address as ERRLOG_ADDR_LO and ERRLOG_ADDR_HI
  typedef struct packed {
    logic [PA_W-APB_DATA_W-1:0] high;
    logic [APB_DATA_W-1:0]      low;
  } pa_words_t;

  // 64-bit counter as its LO and HI words
  typedef struct packed {
    logic [APB_DATA_W-1:0] high;
    logic [APB_DATA_W-1:0] low;
  } count_words_t;

  // Global registers
  typedef struct packed {
    logic [15:0] rsvd;
    logic [7:0]  ways;
    logic [3:0]  log2_sets;
    logic [3:0]  log2_slices;
  } reg_config_t;

  typedef struct packed {
    logic [28:0] rsvd;
    logic        maint_busy;
    logic        commit_pending;
    logic        init_done;
  } reg_status_t;

  typedef struct packed {
    logic [30:0] rsvd;
    logic        commit;
  } reg_commit_t;

  typedef struct packed {
    logic [23:0] rsvd;
    age_t        cycles;
  } reg_age_limit_t;

  typedef struct packed {
    logic [23:0]           rsvd;
    logic [COALESCE_W-1:0] cycles;
  } reg_coalesce_wait_t;

  typedef struct packed {
    logic [7:0]         rsvd;
    logic [SCRUB_W-1:0] cycles;
  } reg_scrub_interval_t;

  // INT_CAUSE and INT_ENABLE
  typedef struct packed {
    logic [APB_DATA_W-INT_CAUSES-1:0]      rsvd_high;
    logic                                  cap_lock;
    logic                                  cap_miss;
    logic                                  rec_wmark1;
    logic                                  rec_wmark;
    logic                                  ring_wmark;
    logic                                  maint_done;
    logic                                  commit_done;
    logic [INT_COMMIT_DONE-ERR_CAUSES-1:0] rsvd_low;
    logic [ERR_CAUSES-1:0]                 err_cause;
  } reg_int_t;

  typedef struct packed {
    logic                 valid;
    logic [18:0]          rsvd_high;
    logic [ERR_SRC_W-1:0] source;
    logic [2:0]           rsvd_low;
    hly_err_cause_e       cause;
  } reg_errlog_info_t;

  typedef struct packed {
    logic [23:0]                rsvd;
    logic [PA_W-APB_DATA_W-1:0] addr;
  } reg_errlog_addr_hi_t;

  typedef struct packed {
    logic                   overflow;
    logic [ERR_COUNT_W-1:0] count;
  } reg_errlog_count_t;

  typedef struct packed {
    logic [15:0] rsvd;
    way_mask_t   way_mask;
  } reg_part_mask_t;

  typedef struct packed {
    logic [5:0]            rsvd_high;
    logic [BW_BURST_W-1:0] burst;
    logic [1:0]            rsvd_low;
    logic [BW_RATE_W-1:0]  rate;
    hly_bw_mode_e          mode;
  } reg_bw_ctrl_t;

  // Windows
  // The spare bits follow the ring field's width, so the word stays 32 bits
  // in the small builds of the proofs
  typedef struct packed {
    logic [21-RING_W:0] rsvd;
    logic               discard;
    logic               nt;
    ring_t              ring;
    part_t              part;
    logic               iso;
    hly_mode_e          mode;
    logic               cacheable;
    logic               en;
  } reg_win_ctrl_t;

  // WIN_BASE, WIN_LIMIT, WIN_REMAP, RING_BASE and REC_BASE
  typedef struct packed {
    logic [11:0] rsvd;
    mb_t         pa;
  } reg_pa_mb_t;

  // Rings and record rings
  typedef struct packed {
    logic [14:0]              rsvd_high;
    logic                     inflight;
    logic [PORT_CHANNELS-1:0] channel_map;
    logic [3:0]               rsvd_low;
    logic                     port;
    hly_policy_e              policy;
    logic                     en;
  } reg_ring_ctrl_t;

  typedef struct packed {
    logic [23:0] rsvd_high;
    part_t       part;
    logic [3:0]  rsvd_low;
    logic        en;
  } reg_rec_ctrl_t;

  // RING_SIZE and REC_SIZE
  typedef struct packed {
    logic [23:0]            rsvd;
    logic [RING_SIZE_W-1:0] size;
  } reg_ring_size_t;

  // RING_PROD, RING_CONS, REC_PROD and REC_CONS
  typedef struct packed {
    logic                 wrap;
    logic [6:0]           rsvd;
    logic [PTR_OFF_W-1:0] offset;
  } reg_ring_ptr_t;

  // RING_WMARK and REC_WMARK
  typedef struct packed {
    logic [7:0]           rsvd;
    logic [PTR_OFF_W-1:0] fill_level;
  } reg_ring_wmark_t;

  // Trigger capture
  typedef struct packed {
    logic [APB_DATA_W-LOG2_SEGS_W-1:0] rsvd;
    log2_segs_t                        log2_segs;
  } reg_cap_ctrl_t;

  typedef struct packed {
    logic [APB_DATA_W-RING_OFF_W-1:0] rsvd;
    ring_off_t                        lines;
  } reg_cap_post_t;

  typedef struct packed {
    logic [30:0] rsvd;
    logic        go;
  } reg_cap_trigger_t;

  typedef struct packed {
    logic [APB_DATA_W-SEGS-1:0] rsvd;
    seg_mask_t                  segs;
  } reg_cap_free_t;

  typedef struct packed {
    logic [1:0]     rsvd;
    hly_cap_state_e state;
    seg_t           closing;
    seg_t           reserved;
    seg_t           active;
    seg_mask_t      locked;
  } reg_cap_status_t;

  typedef struct packed {
    logic [CAP_MISSED_W-1:0] count;
  } reg_cap_missed_t;

  // Channels
  typedef struct packed {
    logic [29:0] rsvd;
    logic        resync;
    logic        en;
  } reg_ch_ctrl_t;

  // Maintenance
  typedef struct packed {
    logic             start;
    logic [23:0]      rsvd;
    part_t            part;
    hly_maint_scope_e scope;
    hly_maint_op_e    op;
  } reg_maint_cmd_t;

  // MAINT_START_LO and MAINT_END_LO
  typedef struct packed {
    logic [LA_LOW_W-1:0]   addr;
    logic [LINE_OFF_W-1:0] rsvd;
  } reg_maint_addr_lo_t;

  // MAINT_START_HI and MAINT_END_HI
  typedef struct packed {
    logic [23:0]          rsvd;
    logic [LA_HIGH_W-1:0] addr;
  } reg_maint_addr_hi_t;

  typedef struct packed {
    logic [30:0] rsvd;
    logic        busy;
  } reg_maint_status_t;

  // Events
  typedef struct packed {
    logic [30:0] rsvd;
    logic        snapshot;
  } reg_evt_snapshot_t;

  // A register word seen through each layout. Every member is one word wide,
  // so a layout that drifts from 32 bits fails to compile.
  typedef union packed {
    reg_word_t           word;
    reg_config_t         configuration;
    reg_status_t         status;
    reg_commit_t         commit;
    reg_age_limit_t      age_limit;
    reg_coalesce_wait_t  coalesce_wait;
    reg_scrub_interval_t scrub_interval;
    reg_int_t            int_cause;
    reg_errlog_info_t    errlog_info;
    reg_errlog_addr_hi_t errlog_addr_hi;
    reg_errlog_count_t   errlog_count;
    reg_part_mask_t      part_mask;
    reg_bw_ctrl_t        bw_ctrl;
    reg_win_ctrl_t       win_ctrl;
    reg_pa_mb_t          pa_mb;
    reg_ring_ctrl_t      ring_ctrl;
    reg_rec_ctrl_t       rec_ctrl;
    reg_ring_size_t      ring_size;
    reg_ring_ptr_t       ring_ptr;
    reg_ring_wmark_t     ring_wmark;
    reg_cap_ctrl_t       cap_ctrl;
    reg_cap_post_t       cap_post;
    reg_cap_trigger_t    cap_trigger;
    reg_cap_free_t       cap_free;
    reg_cap_status_t     cap_status;
    reg_cap_missed_t     cap_missed;
    reg_ch_ctrl_t        ch_ctrl;
    reg_maint_cmd_t      maint_cmd;
    reg_maint_addr_lo_t  maint_addr_lo;
    reg_maint_addr_hi_t  maint_addr_hi;
    reg_maint_status_t   maint_status;
    reg_evt_snapshot_t   evt_snapshot;
  } reg_layout_t;

  // Implemented interrupt cause bits
  localparam reg_int_t INT_MASK = '{
      err_cause: '1,
      commit_done: 1'b1,
      maint_done: 1'b1,
      ring_wmark: 1'b1,
      rec_wmark: 1'b1,
      rec_wmark1: 1'b1,
      cap_miss: 1'b1,
      cap_lock: 1'b1,
      default: '0
  };

  // ==========================================================================
  // Register decode
  // ==========================================================================

  typedef enum logic [4:0] {
    K_NONE,
    K_ID,
    K_CONFIG,
    K_STATUS,
    K_COMMIT,
    K_AGE_LIMIT,
    K_COALESCE,
    K_SCRUB,
    K_INT_CAUSE,
    K_INT_ENABLE,
    K_ERR_INFO,
    K_ERR_ADDR_LO,
    K_ERR_ADDR_HI,
    K_ERR_COUNT,
    K_PART_MASK,
    K_WIN_SHADOW,
    K_WIN_ACTIVE,
    K_RING,
    K_CAP,
    K_REC,
    K_CHAN,
    K_MAINT,
    K_SNAPSHOT,
    K_PART_COUNT,
    K_CH_CLASS,
    K_BW_CTRL,
    K_MEM_LINES
  } reg_kind_e;

  // Ring or partition number of a register group. Channels take the whole
  // unit field and record rings its lowest bit.
  localparam int unsigned UNIT_IDX_W = 3;

  typedef logic [UNIT_IDX_W-1:0] unit_idx_t;

  // Decoded register
  typedef struct packed {
    reg_kind_e  kind;
    logic [3:0] unit;
    logic [3:0] word;
  } reg_sel_t;

  function automatic reg_sel_t decode(logic [APB_ADDR_W-1:2] addr);
    reg_sel_t result;
    result = '{kind: K_NONE, unit: '0, word: '0};
    if (addr[15:12] == 4'h0) begin
      case (addr[11:8])
        4'h0: begin
          case (addr[7:2])
            6'h00:   result.kind = K_ID;
            6'h01:   result.kind = K_CONFIG;
            6'h02:   result.kind = K_STATUS;
            6'h03:   result.kind = K_COMMIT;
            6'h04:   result.kind = K_AGE_LIMIT;
            6'h05:   result.kind = K_COALESCE;
            6'h06:   result.kind = K_SCRUB;
            6'h08:   result.kind = K_INT_CAUSE;
            6'h09:   result.kind = K_INT_ENABLE;
            6'h0C:   result.kind = K_ERR_INFO;
            6'h0D:   result.kind = K_ERR_ADDR_LO;
            6'h0E:   result.kind = K_ERR_ADDR_HI;
            6'h0F:   result.kind = K_ERR_COUNT;
            default: result.kind = K_NONE;
          endcase
          if (addr[7:5] == 3'b010) begin
            result.kind = K_PART_MASK;
            result.unit = {1'b0, addr[4:2]};
          end
          if (addr[7:5] == 3'b110) begin
            result.kind = K_BW_CTRL;
            result.unit = {1'b0, addr[4:2]};
          end
        end
        4'h1, 4'h2: begin
          result.kind = (addr[9:8] == 2'h1) ? K_WIN_SHADOW : K_WIN_ACTIVE;
          result.unit = addr[7:4];
          result.word = {2'b0, addr[3:2]};
        end
        4'h3: begin
          if (addr[4:2] <= CAP_MISSED_WORD) begin
            result.kind = K_CAP;
            result.unit = {1'b0, addr[7:5]};
            result.word = {1'b0, addr[4:2]};
          end
        end
        4'h4: begin
          result.kind = K_RING;
          result.unit = {1'b0, addr[7:5]};
          result.word = {1'b0, addr[4:2]};
        end
        4'h5: begin
          if (addr[7:5] < 3'(STASH_PORTS) && addr[4:2] <= REC_WMARK) begin
            result.kind = K_REC;
            result.unit = {3'b0, addr[5]};
            result.word = {1'b0, addr[4:2]};
          end
        end
        4'h6: begin
          if (addr[3:2] != 2'h3) begin
            result.kind = K_CHAN;
            result.unit = addr[7:4];
            result.word = {2'b0, addr[3:2]};
          end
        end
        4'h7: begin
          if (addr[7:2] <= 6'h06) begin
            result.kind = K_MAINT;
            result.word = {1'b0, addr[4:2]};
          end
        end
        4'h8: begin
          if (addr[7:2] == 6'h00) begin
            result.kind = K_SNAPSHOT;
          end
        end
        4'h9: begin
          if (addr[4:2] <= 3'h5) begin
            result.kind = K_PART_COUNT;
            result.unit = {1'b0, addr[7:5]};
            result.word = {1'b0, addr[4:2]};
          end
        end
        // Channels 8 to 15 sit 0x400 above channels 0 to 7, past the memory line counters
        4'hA, 4'hB, 4'hE, 4'hF: begin
          if (addr[5:3] < 3'(CLASSES)) begin
            result.kind = K_CH_CLASS;
            result.unit = {addr[10], addr[8:6]};
            result.word = addr[5:2];
          end
        end
        4'hC, 4'hD: begin
          if (!addr[4]) begin
            result.kind = K_MEM_LINES;
            result.unit = {1'b0, addr[8:6]};
            result.word = {1'b0, addr[5], addr[3:2]};
          end
        end
        default: result.kind = K_NONE;
      endcase
    end
    return result;
  endfunction

  // ==========================================================================
  // Field packing
  // ==========================================================================

  function automatic reg_word_t win_word(hly_win_t win, logic [1:0] word);
    reg_layout_t result;
    result = '0;
    case (word)
      WIN_CTRL: begin
        result.win_ctrl.en        = win.en;
        result.win_ctrl.cacheable = win.cacheable;
        result.win_ctrl.mode      = win.mode;
        result.win_ctrl.iso       = win.iso;
        result.win_ctrl.part      = win.part;
        result.win_ctrl.ring      = win.ring;
        result.win_ctrl.nt        = win.nt;
        result.win_ctrl.discard   = win.discard;
      end
      WIN_BASE:  result.pa_mb.pa = win.base;
      WIN_LIMIT: result.pa_mb.pa = win.limit;
      WIN_REMAP: result.pa_mb.pa = win.remap;
      default:   result = '0;
    endcase
    return result.word;
  endfunction

  function automatic hly_win_t win_write(hly_win_t win, logic [1:0] word, reg_layout_t value);
    hly_win_t result;
    result = win;
    case (word)
      WIN_CTRL: begin
        result.en        = value.win_ctrl.en;
        result.cacheable = value.win_ctrl.cacheable;
        result.mode      = value.win_ctrl.mode;
        result.iso       = value.win_ctrl.iso;
        result.part      = value.win_ctrl.part;
        result.ring      = value.win_ctrl.ring;
        result.nt        = value.win_ctrl.nt;
        result.discard   = value.win_ctrl.discard;
      end
      WIN_BASE:  result.base = value.pa_mb.pa;
      WIN_LIMIT: result.limit = value.pa_mb.pa;
      WIN_REMAP: result.remap = value.pa_mb.pa;
      default:   result = win;
    endcase
    return result;
  endfunction

  function automatic reg_word_t ptr_word(hly_ring_ptr_t ptr);
    reg_layout_t result;
    result                 = '0;
    result.ring_ptr.wrap   = ptr.wrap;
    result.ring_ptr.offset = ptr.off;
    return result.word;
  endfunction

  function automatic hly_ring_ptr_t ptr_from_word(reg_ring_ptr_t word);
    return '{wrap: word.wrap, off: word.offset};
  endfunction

  function automatic reg_word_t ring_ctrl_word(hly_ring_cfg_t ring, logic inflight);
    reg_layout_t result;
    result                       = '0;
    result.ring_ctrl.en          = ring.en;
    result.ring_ctrl.policy      = ring.policy;
    result.ring_ctrl.port        = ring.port;
    result.ring_ctrl.channel_map = ring.channel_map;
    result.ring_ctrl.inflight    = inflight;
    return result.word;
  endfunction

  function automatic reg_word_t rec_ctrl_word(logic en, part_t part);
    reg_layout_t result;
    result               = '0;
    result.rec_ctrl.en   = en;
    result.rec_ctrl.part = part;
    return result.word;
  endfunction

  function automatic reg_word_t bw_word(hly_bw_cfg_t bw);
    reg_layout_t result;
    result               = '0;
    result.bw_ctrl.mode  = bw.mode;
    result.bw_ctrl.rate  = bw.rate;
    result.bw_ctrl.burst = bw.burst;
    return result.word;
  endfunction

  function automatic hly_bw_cfg_t bw_from_word(reg_bw_ctrl_t word);
    return '{mode: word.mode, rate: word.rate, burst: word.burst};
  endfunction

  // Settings under which a partition could never read again
  function automatic logic bw_refused(hly_bw_cfg_t bw);
    return (bw.mode == BW_RSVD) || ((bw.mode == BW_HARD) && (bw.rate == '0))
        || ((bw.mode != BW_OFF) && (bw.burst == '0));
  endfunction

  function automatic reg_word_t count_word(count_words_t count, logic high);
    return high ? count.high : count.low;
  endfunction

  // A new consumer pointer must lie from the consumer to the producer in ring order
  function automatic logic cons_in_order(hly_ring_ptr_t cons, hly_ring_ptr_t prod,
                                         hly_ring_ptr_t value, logic [RING_SIZE_W-1:0] size);
    logic [PTR_OFF_W-1:0] entries;
    logic [  PTR_OFF_W:0] step;
    logic [  PTR_OFF_W:0] fill;
    entries = ring_entries(size);
    step    = ring_distance(cons, value, entries);
    fill    = ring_distance(cons, prod, entries);
    return (value.off < entries) && (step <= fill);
  endfunction

  // The same check as bounds on the written offset, one per wrap case of the
  // value. The bounds depend on the ring alone, so the write data meets only
  // comparators. Past the modulus the span wraps round, and the offset then
  // has to pass only one of its bounds.
  typedef struct packed {
    logic [PTR_OFF_W:0] first;
    logic [PTR_OFF_W:0] last;
    logic               wraps;
  } hly_cons_span_t;

  function automatic hly_cons_span_t [1:0] cons_spans(hly_ring_ptr_t cons, hly_ring_ptr_t prod,
                                                      logic [RING_SIZE_W-1:0] size);
    hly_cons_span_t [        1:0] result;
    logic           [PTR_OFF_W:0] entries;
    logic           [PTR_OFF_W:0] base;
    logic           [PTR_OFF_W:0] reach;
    logic                         reach_low;
    logic                         base_inside;
    entries         = {1'b0, ring_entries(size)};
    base            = {1'b0, cons.off};
    reach           = {1'b0, prod.off} + ((prod.wrap != cons.wrap) ? entries : '0);
    reach_low       = reach < base;
    base_inside     = base < entries;
    result[0].first = base;
    result[0].last  = reach;
    result[0].wraps = reach_low;
    result[1].first = base - entries;
    result[1].last  = reach - entries;
    result[1].wraps = (reach >= entries) ? (reach_low || base_inside) : (reach_low && base_inside);
    return result;
  endfunction

  function automatic logic cons_in_span(hly_cons_span_t span, logic [PTR_OFF_W-1:0] off,
                                        logic [RING_SIZE_W-1:0] size);
    logic above;
    logic below;
    above = {1'b0, off} >= span.first;
    below = {1'b0, off} <= span.last;
    return (off < ring_entries(size)) && (span.wraps ? (above || below) : (above && below));
  endfunction

  function automatic reg_word_t merge(reg_word_t old, reg_word_t value, reg_word_t mask);
    return (old & ~mask) | (value & mask);
  endfunction

  function automatic hly_ring_ptr_t merge_ptr(hly_ring_ptr_t ptr, reg_word_t value,
                                              reg_word_t mask);
    reg_layout_t result;
    result = merge(ptr_word(ptr), value, mask);
    return ptr_from_word(result.ring_ptr);
  endfunction

  // Trigger capture
  function automatic reg_word_t cap_status_word(hly_cap_status_t status);
    reg_layout_t result;
    result                     = '0;
    result.cap_status.state    = status.state;
    result.cap_status.closing  = status.closing;
    result.cap_status.reserved = status.reserved;
    result.cap_status.active   = status.active;
    result.cap_status.locked   = status.locked;
    return result.word;
  endfunction

  // Segments of a ring split 2^log2_segs ways
  function automatic seg_mask_t cap_segs(log2_segs_t log2_segs);
    logic [SEGS:0] segs;
    segs = ~({(SEGS + 1) {1'b1}} << (1 << log2_segs));
    return segs[SEGS-1:0];
  endfunction

  function automatic logic cap_log2_segs_valid(log2_segs_t log2_segs);
    return (log2_segs >= log2_segs_t'(LOG2_SEGS_MIN)) && (log2_segs <= log2_segs_t'(LOG2_SEGS_MAX));
  endfunction

  // CAP_POST may not pass the segment's lines less one burst. The sum is
  // compared, so a segment shorter than a burst refuses every value.
  function automatic logic cap_post_fits(ring_off_t post, logic [RING_SIZE_W-1:0] size,
                                         log2_segs_t log2_segs);
    logic [RING_OFF_W:0] seg_lines;
    seg_lines = {1'b0, ring_entries(size) >> log2_segs};
    return ({1'b0, post} + (RING_OFF_W + 1)'(BURST_LINES)) <= seg_lines;
  endfunction

  function automatic hly_rec_ring_t rec_ring(hly_rec_cfg_t rec);
    return '{en: rec.en, part: rec.part, base: rec.base, size: rec.size, cons: rec.cons};
  endfunction

endpackage
