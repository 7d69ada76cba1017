// ============================================================================
// hly_regs.sv : APB register block, window commit and interrupts
// ============================================================================

module hly_regs
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned SLICES      = FULL_SLICES,
    parameter int unsigned SETS        = FULL_SETS,
    parameter int unsigned N_ERR       = 16,
    parameter int unsigned COMMIT_HOLD = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB completer
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    input  logic [             2:0] i_apb_pprot,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // Window table and commit
    output hly_win_table_t               o_win_active,
    output hly_win_table_t               o_win_shadow,
    output logic           [WINDOWS-1:0] o_win_changed,
    output logic                         o_commit_pending,
    input  logic           [WINDOWS-1:0] i_win_busy,

    // Run-time settings
    output hly_cfg_t o_cfg,

    // Errors and status
    input logic     [N_ERR-1:0] i_err_valid,
    input hly_err_t [N_ERR-1:0] i_err,
    input logic                 i_init_done,

    // Rings and record ring
    output hly_ring_cfg_t [RINGS-1:0]              o_ring,
    input  hly_ring_ptr_t [RINGS-1:0]              i_ring_prod,
    input  logic          [RINGS-1:0]              i_ring_cons_set,
    input  hly_ring_ptr_t [RINGS-1:0]              i_ring_cons,
    input  logic          [RINGS-1:0][COUNT_W-1:0] i_ring_loss,
    output hly_rec_cfg_t                           o_rec,
    input  hly_ring_ptr_t                          i_rec_prod,

    // Channel settings
    output hly_chan_cfg_t [CHANNELS-1:0]                           o_chan,
    input  logic          [CHANNELS-1:0][  SEQ_W-1:0]              i_ch_expect,
    input  logic          [CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] i_ch_class,

    // Maintenance engine
    output hly_maint_cmd_t                  o_maint,
    input  logic                            i_maint_busy,
    input  logic                            i_maint_done,
    input  logic           [APB_DATA_W-1:0] i_maint_kept,
    output logic                            o_cc_valid,
    output la_t                             o_cc_first,
    output la_t                             o_cc_last,
    input  logic                            i_cc_ready,
    input  logic                            i_cc_done,

    // Event counters
    output logic                        o_evt_snapshot,
    input  hly_part_count_t [PARTS-1:0] i_part_count,

    output logic o_irq
);

  localparam int unsigned SLICE_BITS = $clog2(SLICES);
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam reg_word_t CONFIG_VALUE = {16'd0, 8'(WAYS), 4'(SET_BITS), 4'(SLICE_BITS)};

  // ==========================================================================
  // State
  // ==========================================================================

  // APB state
  reg_sel_t                         sel_r;
  reg_sel_t                         sel;
  unit_idx_t                        read_unit;
  reg_word_t                        rdata_r;
  reg_word_t                        rdata_nxt;

  // Windows and commit
  hly_win_table_t                   shadow_r;
  hly_win_table_t                   shadow_nxt;
  hly_win_table_t                   active;
  logic           [    WINDOWS-1:0] changed;
  logic                             pending;
  logic                             commit;
  logic                             commit_done;

  // Global settings
  hly_cfg_t                         cfg_r;
  hly_cfg_t                         cfg_nxt;
  reg_word_t                        int_cause_r;
  reg_word_t                        int_cause_nxt;
  reg_word_t                        int_enable_r;
  reg_word_t                        int_enable_nxt;
  logic                             irq_r;

  // Rings, record ring, channels, maintenance
  hly_ring_cfg_t  [      RINGS-1:0] ring_r;
  hly_ring_cfg_t  [      RINGS-1:0] ring_nxt;
  hly_rec_cfg_t                     rec_r;
  hly_rec_cfg_t                     rec_nxt;
  hly_chan_cfg_t  [   CHANNELS-1:0] chan_r;
  hly_chan_cfg_t  [   CHANNELS-1:0] chan_nxt;
  hly_maint_cmd_t                   maint_r;
  hly_maint_cmd_t                   maint_nxt;
  logic                             snapshot_r;
  logic                             snapshot_nxt;
  logic                             maint_busy;

  // Watermark causes
  logic                             ring_wmark;
  logic                             rec_wmark;

  // Error log
  logic                             log_valid;
  hly_err_t                         log_entry;
  logic           [ERR_COUNT_W-1:0] log_count;
  logic                             log_overflow;
  logic           [ ERR_CAUSES-1:0] err_cause_set;
  logic                             log_clear;
  logic                             cons_refused;
  logic                             cons_race;
  logic                             cons_refused_log;
  hly_err_t       [        N_ERR:0] errors;
  logic           [        N_ERR:0] error_valid;

  // Write checks made at setup
  logic                             read_only_r;
  logic                             refused_r;
  logic                             ring_cons_check_r;
  logic                             rec_cons_check_r;
  logic                             pend_check_r;
  logic                             maint_check_r;
  logic           [      RINGS-1:0] ring_fits_r;
  logic                             rec_fits_r;
  logic                             cons_bad;

  // Access phase
  logic                             setup;
  logic                             access;
  logic                             write;
  reg_word_t                        byte_mask;
  logic                             read_only;
  logic                             refused;
  logic                             accept;
  unit_idx_t                        unit;
  reg_word_t                        value;
  hly_ring_ptr_t                    ring_cons;
  hly_ring_ptr_t                    cons_value;
  hly_ring_ptr_t                    rec_value;

  // ==========================================================================
  // Setup phase: decode and read data
  // ==========================================================================

  // The engine raises busy a cycle after the START pulse, so a read that
  // follows the START write at once would miss it without the pulse
  assign maint_busy = i_maint_busy || maint_r.start;

  assign setup  = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable;
  assign write  = access && i_apb_pwrite;
  assign sel    = decode(i_apb_paddr[APB_ADDR_W-1:2]);
  assign read_unit = sel.unit[UNIT_IDX_W-1:0];

  always_comb begin
    rdata_nxt = '0;
    case (sel.kind)
      K_ID:          rdata_nxt = ID_VALUE;
      K_CONFIG:      rdata_nxt = CONFIG_VALUE;
      K_STATUS:      rdata_nxt = {29'd0, maint_busy, pending, i_init_done};
      K_AGE_LIMIT:   rdata_nxt = reg_word_t'(cfg_r.age_limit);
      K_COALESCE:    rdata_nxt = reg_word_t'(cfg_r.coalesce_wait);
      K_SCRUB:       rdata_nxt = reg_word_t'(cfg_r.scrub_interval);
      K_INT_CAUSE:   rdata_nxt = int_cause_r;
      K_INT_ENABLE:  rdata_nxt = int_enable_r;
      K_ERR_INFO: begin
        rdata_nxt = {log_valid, 19'd0, log_entry.src, 3'd0, log_entry.cause};
      end
      K_ERR_ADDR_LO: rdata_nxt = log_entry.addr[31:0];
      K_ERR_ADDR_HI: rdata_nxt = reg_word_t'(log_entry.addr[PA_W-1:32]);
      K_ERR_COUNT:   rdata_nxt = {log_overflow, log_count};
      K_PART_MASK:   rdata_nxt = reg_word_t'(cfg_r.part_mask[read_unit]);
      K_WIN_SHADOW:  rdata_nxt = win_word(shadow_r[sel.unit], sel.word[1:0]);
      K_WIN_ACTIVE:  rdata_nxt = win_word(active[sel.unit], sel.word[1:0]);
      K_RING: begin
        case (sel.word[2:0])
          RING_CTRL:
          rdata_nxt = ring_ctrl_word(ring_r[read_unit].en, ring_r[read_unit].policy,
                                     ring_r[read_unit].channel_map);
          RING_BASE: rdata_nxt = reg_word_t'(ring_r[read_unit].base);
          RING_SIZE: rdata_nxt = reg_word_t'(ring_r[read_unit].size);
          RING_PROD: rdata_nxt = ptr_word(i_ring_prod[read_unit]);
          RING_CONS: rdata_nxt = ptr_word(ring_r[read_unit].cons);
          RING_WMARK: rdata_nxt = reg_word_t'(ring_r[read_unit].wmark);
          RING_LOSS_LO: rdata_nxt = count_word(i_ring_loss[read_unit], 1'b0);
          default: rdata_nxt = count_word(i_ring_loss[read_unit], 1'b1);
        endcase
      end
      K_REC: begin
        case (sel.word[2:0])
          REC_CTRL: rdata_nxt = rec_ctrl_word(rec_r.en, rec_r.part);
          REC_BASE: rdata_nxt = reg_word_t'(rec_r.base);
          REC_SIZE: rdata_nxt = reg_word_t'(rec_r.size);
          REC_PROD: rdata_nxt = ptr_word(i_rec_prod);
          REC_CONS: rdata_nxt = ptr_word(rec_r.cons);
          default:  rdata_nxt = reg_word_t'(rec_r.wmark);
        endcase
      end
      K_CHAN: begin
        case (sel.word[1:0])
          CH_CTRL:      rdata_nxt = reg_word_t'(chan_r[read_unit].en);
          CH_START_SEQ: rdata_nxt = chan_r[read_unit].start_seq;
          default:      rdata_nxt = i_ch_expect[read_unit];
        endcase
      end
      K_MAINT: begin
        case (sel.word[2:0])
          MAINT_CMD:      rdata_nxt = {25'd0, maint_r.part, maint_r.scope, maint_r.op};
          MAINT_START_LO: rdata_nxt = {maint_r.first[25:0], 6'd0};
          MAINT_START_HI: rdata_nxt = reg_word_t'(maint_r.first[LA_W-1:26]);
          MAINT_END_LO:   rdata_nxt = {maint_r.last[25:0], 6'd0};
          MAINT_END_HI:   rdata_nxt = reg_word_t'(maint_r.last[LA_W-1:26]);
          MAINT_STATUS:   rdata_nxt = reg_word_t'(maint_busy);
          default:        rdata_nxt = i_maint_kept;
        endcase
      end
      K_PART_COUNT: begin
        case (sel.word[2:1])
          2'd0:    rdata_nxt = count_word(i_part_count[read_unit].occ, sel.word[0]);
          2'd1:    rdata_nxt = count_word(i_part_count[read_unit].hit, sel.word[0]);
          default: rdata_nxt = count_word(i_part_count[read_unit].miss, sel.word[0]);
        endcase
      end
      K_CH_CLASS: begin
        for (int unsigned k = 0; k < CLASSES; k++) begin
          if (sel.word[3:1] == 3'(k)) begin
            rdata_nxt = count_word(i_ch_class[read_unit][k], sel.word[0]);
          end
        end
      end
      default:       rdata_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_r   <= '{kind: K_NONE, unit: '0, word: '0};
      rdata_r <= '0;
    end else if (setup) begin
      sel_r   <= sel;
      rdata_r <= rdata_nxt;
    end
  end

  // ==========================================================================
  // Setup phase: write checks
  // ==========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{i_apb_pstrb[lane]}};
    end
  end

  hly_regs_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_setup          (setup),
      .i_sel            (sel),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_byte_mask      (byte_mask),
      .i_shadow         (shadow_r),
      .i_ring           (ring_r),
      .i_rec_en         (rec_r.en),
      .i_rec_part       (rec_r.part),
      .i_rec_size       (rec_r.size),
      .i_rec_cons       (rec_r.cons),
      .i_ring_cons_set  (i_ring_cons_set),
      .i_ring_cons      (i_ring_cons),
      .i_ring_prod      (i_ring_prod),
      .i_rec_prod       (i_rec_prod),
      .o_read_only      (read_only_r),
      .o_refused        (refused_r),
      .o_pend_check     (pend_check_r),
      .o_maint_check    (maint_check_r),
      .o_ring_cons_check(ring_cons_check_r),
      .o_rec_cons_check (rec_cons_check_r),
      .o_ring_fits      (ring_fits_r),
      .o_rec_fits       (rec_fits_r)
  );

  // ==========================================================================
  // Access phase
  // ==========================================================================

  // Every writable register reads back what it holds, so the word captured in
  // the setup phase is the base that the strobes merge into. Consumer pointers
  // also move by hardware and merge into their live value.
  assign unit = sel_r.unit[UNIT_IDX_W-1:0];
  assign value = merge(rdata_r, i_apb_pwdata, byte_mask);
  assign ring_cons = ring_r[unit].cons;
  assign cons_value = merge_ptr(
      ring_cons, i_apb_pwdata[31], i_apb_pwdata[PTR_OFF_W-1:0], i_apb_pstrb
  );
  assign rec_value = merge_ptr(
      rec_r.cons, i_apb_pwdata[31], i_apb_pwdata[PTR_OFF_W-1:0], i_apb_pstrb
  );

  assign read_only = read_only_r;

  // A consumer write that meets the overwrite policy's move of the same
  // pointer is refused, so that neither update is lost without a trace
  assign cons_race = ring_cons_check_r && i_ring_cons_set[unit];
  assign cons_bad = (ring_cons_check_r && !ring_fits_r[unit]) || (rec_cons_check_r && !rec_fits_r);
  assign cons_refused = cons_bad || cons_race;
  assign refused = refused_r || (pend_check_r && pending) || (maint_check_r && maint_busy);

  assign accept = write && (sel_r.kind != K_NONE) && !read_only && !refused && !cons_refused;

  assign o_apb_pready = 1'b1;
  assign o_apb_prdata = (access && !i_apb_pwrite) ? rdata_r : '0;
  assign o_apb_pslverr = access && ((sel_r.kind == K_NONE)
                                    || (i_apb_pwrite && (read_only || refused || cons_refused)));

  // ==========================================================================
  // Register writes
  // ==========================================================================

  always_comb begin
    shadow_nxt      = shadow_r;
    cfg_nxt         = cfg_r;
    int_enable_nxt  = int_enable_r;
    ring_nxt        = ring_r;
    rec_nxt         = rec_r;
    chan_nxt        = chan_r;
    maint_nxt       = maint_r;
    snapshot_nxt    = 1'b0;
    log_clear       = 1'b0;
    maint_nxt.start = 1'b0;
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      chan_nxt[ch].resync = 1'b0;
    end

    if (accept) begin
      case (sel_r.kind)
        K_AGE_LIMIT:  cfg_nxt.age_limit = value[AGE_W-1:0];
        K_COALESCE:   cfg_nxt.coalesce_wait = value[COALESCE_W-1:0];
        K_SCRUB:      cfg_nxt.scrub_interval = value[SCRUB_W-1:0];
        K_INT_ENABLE: int_enable_nxt = value & INT_MASK;
        K_ERR_COUNT:  log_clear = 1'b1;
        K_PART_MASK:  cfg_nxt.part_mask[unit] = value[WAYS-1:0];
        K_WIN_SHADOW: begin
          shadow_nxt[sel_r.unit] =
              win_write(shadow_r[sel_r.unit], sel_r.word[1:0], value[MB_W-1:0]);
        end
        K_RING: begin
          case (sel_r.word[2:0])
            RING_CTRL: begin
              ring_nxt[unit].en          = value[0];
              ring_nxt[unit].policy      = hly_policy_e'(value[2:1]);
              ring_nxt[unit].channel_map = value[15:8];
              if (value[0] && !ring_r[unit].en) begin
                ring_nxt[unit].cons = '0;
              end
            end
            RING_BASE:  ring_nxt[unit].base = value[MB_W-1:0];
            RING_SIZE:  ring_nxt[unit].size = value[RING_SIZE_W-1:0];
            RING_CONS:  ring_nxt[unit].cons = cons_value;
            RING_WMARK: ring_nxt[unit].wmark = value[PTR_OFF_W-1:0];
            default:    ring_nxt[unit].wmark = ring_r[unit].wmark;
          endcase
        end
        K_REC: begin
          case (sel_r.word[2:0])
            REC_CTRL: begin
              rec_nxt.en   = value[0];
              rec_nxt.part = value[7:5];
              if (value[0] && !rec_r.en) begin
                rec_nxt.cons = '0;
              end
            end
            REC_BASE:  rec_nxt.base = value[MB_W-1:0];
            REC_SIZE:  rec_nxt.size = value[RING_SIZE_W-1:0];
            REC_CONS:  rec_nxt.cons = rec_value;
            REC_WMARK: rec_nxt.wmark = value[PTR_OFF_W-1:0];
            default:   rec_nxt.wmark = rec_r.wmark;
          endcase
        end
        K_CHAN: begin
          if (sel_r.word[1:0] == CH_CTRL) begin
            chan_nxt[unit].en     = value[0];
            chan_nxt[unit].resync = value[1];
          end else begin
            chan_nxt[unit].start_seq = value;
          end
        end
        K_MAINT: begin
          case (sel_r.word[2:0])
            MAINT_CMD: begin
              maint_nxt.op    = hly_maint_op_e'(value[1:0]);
              maint_nxt.scope = hly_maint_scope_e'(value[3:2]);
              maint_nxt.part  = value[6:4];
              maint_nxt.start = value[31];
            end
            MAINT_START_LO: maint_nxt.first[25:0] = value[31:6];
            MAINT_START_HI: maint_nxt.first[LA_W-1:26] = value[LA_W-27:0];
            MAINT_END_LO:   maint_nxt.last[25:0] = value[31:6];
            default:        maint_nxt.last[LA_W-1:26] = value[LA_W-27:0];
          endcase
        end
        K_SNAPSHOT:   snapshot_nxt = value[0];
        default:      snapshot_nxt = 1'b0;
      endcase
    end

    // Overwrite moves of RING_CONS
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (i_ring_cons_set[r]) begin
        ring_nxt[r].cons = i_ring_cons[r];
      end
      cfg_nxt.ring_overwrite[r] = (ring_nxt[r].policy == POLICY_OVERWRITE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
      int_enable_r <= '0;
      rec_r <= '{en: 1'b0, part: '0, base: '0, size: RING_SIZE_W'(1), cons: '0, wmark: '0};
      maint_r <= '0;
      snapshot_r <= 1'b0;
      cfg_r.ring_overwrite <= '0;
      cfg_r.age_limit <= AGE_LIMIT_RESET;
      cfg_r.coalesce_wait <= COALESCE_WAIT_RESET;
      cfg_r.scrub_interval <= '0;
      for (int unsigned p = 0; p < PARTS; p++) begin
        cfg_r.part_mask[p] <= '1;
      end
      for (int unsigned r = 0; r < RINGS; r++) begin
        ring_r[r] <= '{
            en: 1'b0,
            policy: POLICY_BACKPRESSURE,
            channel_map: '0,
            base: '0,
            size: RING_SIZE_W'(1),
            cons: '0,
            wmark: '0
        };
      end
      for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
        chan_r[ch] <= '0;
      end
    end else begin
      shadow_r     <= shadow_nxt;
      int_enable_r <= int_enable_nxt;
      rec_r        <= rec_nxt;
      maint_r      <= maint_nxt;
      snapshot_r   <= snapshot_nxt;
      ring_r       <= ring_nxt;
      chan_r       <= chan_nxt;
      cfg_r        <= cfg_nxt;
    end
  end

  // ==========================================================================
  // Window commit and watermarks
  // ==========================================================================

  assign commit = accept && sel_r.kind == K_COMMIT && i_apb_pstrb[0] && i_apb_pwdata[0];

  hly_regs_commit #(
      .COMMIT_HOLD(COMMIT_HOLD)
  ) u_commit (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_shadow  (shadow_r),
      .i_commit  (commit),
      .i_win_busy(i_win_busy),
      .o_active  (active),
      .o_changed (changed),
      .o_pending (pending),
      .o_done    (commit_done),
      .o_cc_valid(o_cc_valid),
      .o_cc_first(o_cc_first),
      .o_cc_last (o_cc_last),
      .i_cc_ready(i_cc_ready),
      .i_cc_done (i_cc_done)
  );

  hly_regs_wmark u_wmark (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ring      (ring_r),
      .i_ring_prod (i_ring_prod),
      .i_rec_en    (rec_r.en),
      .i_rec_size  (rec_r.size),
      .i_rec_cons  (rec_r.cons),
      .i_rec_wmark (rec_r.wmark),
      .i_rec_prod  (i_rec_prod),
      .o_ring_wmark(ring_wmark),
      .o_rec_wmark (rec_wmark)
  );

  // ==========================================================================
  // Error log and interrupts
  // ==========================================================================

  // The refusal enters the log in its own access cycle, so its entry can be
  // read from the third cycle after PSLVERR
  assign cons_refused_log = write && cons_refused;

  assign errors = {
    hly_err_t
'{cause: ERR_CONS_REFUSED, src: ERR_SRC_W'(ERR_SRC_REGS), addr: pa_t'(i_apb_paddr)},
    i_err
  };
  assign error_valid = {cons_refused_log, i_err_valid};

  hly_regs_errlog #(
      .N_ERR(N_ERR + 1)
  ) u_errlog (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_err_valid(error_valid),
      .i_err      (errors),
      .i_clear    (log_clear),
      .o_log_valid(log_valid),
      .o_log      (log_entry),
      .o_count    (log_count),
      .o_overflow (log_overflow),
      .o_cause_set(err_cause_set)
  );

  // Events set causes ahead of a clear in the same cycle
  always_comb begin
    reg_word_t set;
    reg_word_t clear;
    set                  = reg_word_t'(err_cause_set);
    set[INT_COMMIT_DONE] = commit_done;
    set[INT_MAINT_DONE]  = i_maint_done;
    set[INT_RING_WMARK]  = ring_wmark;
    set[INT_REC_WMARK]   = rec_wmark;
    clear                = '0;
    if (accept && sel_r.kind == K_INT_CAUSE) begin
      clear = i_apb_pwdata & byte_mask;
    end
    int_cause_nxt = ((int_cause_r & ~clear) | set) & INT_MASK;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_cause_r <= '0;
      irq_r       <= 1'b0;
    end else begin
      int_cause_r <= int_cause_nxt;
      irq_r       <= ((int_cause_r & int_enable_r) != '0);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_win_active     = active;
  assign o_win_shadow     = shadow_r;
  assign o_win_changed    = changed;
  assign o_commit_pending = pending;
  assign o_cfg            = cfg_r;
  assign o_ring           = ring_r;
  assign o_rec            = rec_r;
  assign o_chan           = chan_r;
  assign o_maint          = maint_r;
  assign o_evt_snapshot   = snapshot_r;
  assign o_irq            = irq_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [WINDOWS-1:0] mode_three;

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      mode_three[w] = (shadow_r[w].mode == MODE_RSVD) || (active[w].mode == MODE_RSVD);
    end
  end

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(setup));

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb}
  ));

  a_no_shadow_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending |-> !(accept && sel_r.kind == K_WIN_SHADOW));

  a_no_mode_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_three == '0);

  a_maint_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_r.start |-> !$past(i_maint_busy));

  // A refused consumer write is in the log from the third cycle after PSLVERR
  localparam int unsigned CAUSE_W = $clog2(ERR_CAUSES);

  a_cons_refusal_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cons_refused_log |-> ##1 err_cause_set[CAUSE_W'(ERR_CONS_REFUSED)]
                           ##2 log_valid && (log_count != '0));

  a_refused_write_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && (refused || cons_refused) |=> $stable(
      shadow_r
  ) && $stable(
      ring_r[0].base
  ));
`endif

endmodule
