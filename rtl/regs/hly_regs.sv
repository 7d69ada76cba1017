// ============================================================================
// hly_regs.sv : APB register block, window commit and interrupts
// ============================================================================

module hly_regs
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned SLICES      = FULL_SLICES,
    parameter int unsigned SETS        = FULL_SETS,
    parameter int unsigned N_ERR       = 17,
    parameter int unsigned COMMIT_HOLD = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB completer
    input  logic                    i_apb_psel,
    input  logic                    i_apb_penable,
    input  logic                    i_apb_pwrite,
    input  logic [  APB_ADDR_W-1:2] i_apb_paddr,
    input  logic [  APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_apb_pstrb,
    output logic                    o_apb_pready,
    output logic [  APB_DATA_W-1:0] o_apb_prdata,
    output logic                    o_apb_pslverr,

    // Window table and commit
    output hly_win_table_t               o_win_active,
    output hly_shadow_t                  o_win_shadow,
    output logic           [WINDOWS-1:0] o_win_changed,
    output logic                         o_commit_pending,
    input  logic           [WINDOWS-1:0] i_win_busy,

    // Run-time settings
    output hly_cfg_t o_cfg,

    // Errors and status
    input logic     [N_ERR-1:0] i_err_valid,
    input hly_err_t [N_ERR-1:0] i_err,
    input logic                 i_init_done,

    // Rings and record rings
    output hly_ring_cfg_t [      RINGS-1:0]              o_ring,
    input  hly_ring_ptr_t [      RINGS-1:0]              i_ring_prod,
    input  logic          [      RINGS-1:0]              i_ring_cons_set,
    input  hly_ring_ptr_t [      RINGS-1:0]              i_ring_cons,
    input  logic          [      RINGS-1:0][COUNT_W-1:0] i_ring_loss,
    input  logic          [      RINGS-1:0]              i_ring_inflight,
    output hly_rec_ring_t [STASH_PORTS-1:0]              o_rec,
    input  hly_ring_ptr_t [STASH_PORTS-1:0]              i_rec_prod,

    // Trigger capture
    output hly_cap_cfg_t    [RINGS-1:0]                   o_cap,
    output logic            [RINGS-1:0]                   o_cap_trigger,
    output seg_mask_t       [RINGS-1:0]                   o_cap_free,
    input  hly_cap_status_t [RINGS-1:0]                   i_cap_status,
    input  logic            [RINGS-1:0]                   i_cap_lock,
    output logic            [RINGS-1:0]                   o_cap_miss,
    input  logic            [RINGS-1:0][CAP_MISSED_W-1:0] i_cap_missed,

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
    input  hly_part_count_t [PARTS-1:0]                i_part_count,
    input  hly_mem_count_t  [PARTS-1:0][MEM_PORTS-1:0] i_mem_count,

    output logic o_irq
);

  localparam int unsigned SLICE_BITS = $clog2(SLICES);
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam reg_config_t CONFIG_VALUE = '{
      ways: 8'(WAYS),
      log2_sets: 4'(SET_BITS),
      log2_slices: 4'(SLICE_BITS),
      default: '0
  };

  typedef logic [APB_ADDR_W-1:2] word_addr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // APB transfer
  logic                             setup;
  logic                             first_access_r;
  logic                             write_r;
  word_addr_t                       addr_r;
  reg_word_t                        wdata_r;
  logic           [     STRB_W-1:0] strb_r;
  logic                             pready_r;
  reg_word_t                        prdata_r;
  logic                             pslverr_r;

  // Decode and checks
  reg_sel_t                         sel;
  unit_idx_t                        unit;
  logic                             port;
  reg_word_t                        byte_mask;
  reg_word_t                        rdata;
  reg_word_t                        ring_rdata;
  reg_word_t                        cap_rdata;
  reg_word_t                        written;
  reg_layout_t                      value;
  logic                             write;
  logic                             read_only;
  logic                             field_refused;
  logic                             pend_check;
  logic                             maint_check;
  logic                             ring_cons_check;
  logic                             rec_cons_check;
  logic           [      RINGS-1:0] ring_fits;
  logic           [STASH_PORTS-1:0] rec_fits;
  logic                             cons_race;
  logic                             cons_bad;
  logic                             cons_refused;
  logic                             trigger_refused;
  logic                             refused;
  logic                             error;
  logic                             accept;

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

  // Rings, maintenance and events
  hly_ring_cfg_t  [      RINGS-1:0] ring;
  hly_rec_cfg_t   [STASH_PORTS-1:0] rec;
  hly_maint_cmd_t                   maint_r;
  hly_maint_cmd_t                   maint_nxt;
  la_words_t                        maint_first;
  la_words_t                        maint_first_nxt;
  la_words_t                        maint_last;
  la_words_t                        maint_last_nxt;
  logic                             maint_busy;
  logic                             snapshot_r;
  logic                             snapshot_nxt;
  logic           [      RINGS-1:0] overwrite_nxt;
  logic                             ring_wmark;
  logic           [STASH_PORTS-1:0] rec_wmark;
  hly_cap_cfg_t   [      RINGS-1:0] cap;
  logic                             cap_miss;
  logic                             cap_lock;

  // Error log
  logic                             log_valid;
  hly_err_t                         log_entry;
  pa_words_t                        log_addr;
  logic           [ERR_COUNT_W-1:0] log_count;
  logic                             log_overflow;
  logic           [ ERR_CAUSES-1:0] err_cause_set;
  logic                             log_clear;
  logic                             cons_refused_log;
  hly_err_t       [        N_ERR:0] errors;
  logic           [        N_ERR:0] error_valid;

  // Class counters of the selected channel
  count_t         [            7:0] class_count;

  // Record ring fields of the write checks
  logic           [STASH_PORTS-1:0] rec_en;
  part_t          [STASH_PORTS-1:0] rec_part;
  ring_size_t     [STASH_PORTS-1:0] rec_size;
  hly_ring_ptr_t  [STASH_PORTS-1:0] rec_cons;

  // ==========================================================================
  // Setup phase capture
  // ==========================================================================

  // The pins load flops in the setup phase and nothing else sees them. The
  // decode, checks and write take the first access cycle, with PREADY low,
  // and the response leaves from flops in the second.
  assign setup = i_apb_psel && !i_apb_penable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_access_r <= 1'b0;
    end else begin
      first_access_r <= setup;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) begin
      write_r <= i_apb_pwrite;
      addr_r  <= i_apb_paddr[APB_ADDR_W-1:2];
      wdata_r <= i_apb_pwdata;
      strb_r  <= i_apb_pstrb;
    end
  end

  // ==========================================================================
  // First access cycle: decode and read data
  // ==========================================================================

  // A read or START check comes two cycles after the START pulse at the
  // earliest, when the engine's own busy is up, so the pulse is not added
  assign maint_busy = i_maint_busy;

  assign sel   = decode(addr_r);
  assign unit  = sel.unit[UNIT_IDX_W-1:0];
  assign port  = sel.unit[0];
  assign write = first_access_r && write_r;

  always_comb begin
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      byte_mask[lane*8+:8] = {8{strb_r[lane]}};
    end
  end

  // Class counters of the selected channel, padded to eight so that the
  // class select is a plain mux that never runs past them
  always_comb begin
    class_count = '0;
    for (int unsigned k = 0; k < CLASSES; k++) begin
      class_count[k] = i_ch_class[sel.unit][k];
    end
  end

  assign log_addr    = log_entry.addr;
  assign maint_first = maint_r.first;
  assign maint_last  = maint_r.last;

  always_comb begin
    rdata = '0;
    case (sel.kind)
      K_ID:          rdata = ID_VALUE;
      K_CONFIG:      rdata = CONFIG_VALUE;
      K_STATUS: begin
        rdata = reg_status_t'{
            maint_busy: maint_busy,
            commit_pending: pending,
            init_done: i_init_done,
            default: '0
        };
      end
      K_AGE_LIMIT:   rdata = reg_age_limit_t'{cycles: cfg_r.age_limit, default: '0};
      K_COALESCE:    rdata = reg_coalesce_wait_t'{cycles: cfg_r.coalesce_wait, default: '0};
      K_SCRUB:       rdata = reg_scrub_interval_t'{cycles: cfg_r.scrub_interval, default: '0};
      K_INT_CAUSE:   rdata = int_cause_r;
      K_INT_ENABLE:  rdata = int_enable_r;
      K_ERR_INFO: begin
        rdata = reg_errlog_info_t'{
            valid: log_valid,
            source: log_entry.src,
            cause: log_entry.cause,
            default: '0
        };
      end
      K_ERR_ADDR_LO: rdata = log_addr.low;
      K_ERR_ADDR_HI: rdata = reg_errlog_addr_hi_t'{addr: log_addr.high, default: '0};
      K_ERR_COUNT:   rdata = reg_errlog_count_t'{overflow: log_overflow, count: log_count};
      K_PART_MASK:   rdata = reg_part_mask_t'{way_mask: cfg_r.part_mask[unit], default: '0};
      K_WIN_SHADOW:  rdata = win_word(shadow_r[sel.unit], sel.word[1:0]);
      K_WIN_ACTIVE:  rdata = win_word(active[sel.unit], sel.word[1:0]);
      K_RING, K_REC, K_CHAN: begin
        rdata = ring_rdata;
      end
      K_CAP:         rdata = cap_rdata;
      K_MAINT: begin
        case (sel.word[2:0])
          MAINT_CMD: begin
            rdata = reg_maint_cmd_t'{
                start: 1'b0,
                part: maint_r.part,
                scope: maint_r.scope,
                op: maint_r.op,
                default: '0
            };
          end
          MAINT_START_LO: rdata = reg_maint_addr_lo_t'{addr: maint_first.low, default: '0};
          MAINT_START_HI: rdata = reg_maint_addr_hi_t'{addr: maint_first.high, default: '0};
          MAINT_END_LO:   rdata = reg_maint_addr_lo_t'{addr: maint_last.low, default: '0};
          MAINT_END_HI:   rdata = reg_maint_addr_hi_t'{addr: maint_last.high, default: '0};
          MAINT_STATUS:   rdata = reg_maint_status_t'{busy: maint_busy, default: '0};
          default:        rdata = i_maint_kept;
        endcase
      end
      K_PART_COUNT: begin
        case (sel.word[2:1])
          2'd0:    rdata = count_word(i_part_count[unit].occ, sel.word[0]);
          2'd1:    rdata = count_word(i_part_count[unit].hit, sel.word[0]);
          default: rdata = count_word(i_part_count[unit].miss, sel.word[0]);
        endcase
      end
      K_CH_CLASS:    rdata = count_word(class_count[sel.word[3:1]], sel.word[0]);
      K_BW_CTRL:     rdata = bw_word(cfg_r.bw[unit]);
      K_MEM_LINES: begin
        if (sel.word[1]) begin
          rdata = count_word(i_mem_count[unit][sel.word[2]].wr, sel.word[0]);
        end else begin
          rdata = count_word(i_mem_count[unit][sel.word[2]].rd, sel.word[0]);
        end
      end
      default:       rdata = '0;
    endcase
  end

  // ==========================================================================
  // First access cycle: write checks
  // ==========================================================================

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_en[p]   = rec[p].en;
      rec_part[p] = rec[p].part;
      rec_size[p] = rec[p].size;
      rec_cons[p] = rec[p].cons;
    end
  end

  hly_regs_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_check          (write),
      .i_sel            (sel),
      .i_wdata          (wdata_r),
      .i_byte_mask      (byte_mask),
      .i_shadow         (shadow_r),
      .i_bw             (cfg_r.bw),
      .i_ring           (ring),
      .i_cap            (cap),
      .i_ring_inflight  (i_ring_inflight),
      .i_rec_en         (rec_en),
      .i_rec_part       (rec_part),
      .i_rec_size       (rec_size),
      .i_rec_cons       (rec_cons),
      .i_ring_prod      (i_ring_prod),
      .i_rec_prod       (i_rec_prod),
      .o_read_only      (read_only),
      .o_refused        (field_refused),
      .o_pend_check     (pend_check),
      .o_maint_check    (maint_check),
      .o_ring_cons_check(ring_cons_check),
      .o_rec_cons_check (rec_cons_check),
      .o_ring_fits      (ring_fits),
      .o_rec_fits       (rec_fits)
  );

  // A consumer write that meets an overwrite move of the same pointer is
  // refused, so that neither update is lost without a trace
  assign cons_race = ring_cons_check && i_ring_cons_set[unit];
  assign cons_bad = (ring_cons_check && !ring_fits[unit]) || (rec_cons_check && !rec_fits[port]);
  assign cons_refused = cons_bad || cons_race;
  assign refused = field_refused || trigger_refused || (pend_check && pending)
      || (maint_check && maint_busy);
  assign error = (sel.kind == K_NONE) || (write_r && (read_only || refused || cons_refused));
  assign accept = write && !error;

  // Every writable register reads back what it holds, so its read word is the
  // base that the strobes merge into
  assign value = merge(rdata, wdata_r, byte_mask);
  assign written = wdata_r & byte_mask;

  // ==========================================================================
  // Response
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= first_access_r;
      prdata_r  <= (first_access_r && !write_r) ? rdata : '0;
      pslverr_r <= first_access_r && error;
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // ==========================================================================
  // Register writes
  // ==========================================================================

  always_comb begin
    shadow_nxt      = shadow_r;
    cfg_nxt         = cfg_r;
    int_enable_nxt  = int_enable_r;
    maint_nxt       = maint_r;
    maint_first_nxt = maint_first;
    maint_last_nxt  = maint_last;
    snapshot_nxt    = 1'b0;
    log_clear       = 1'b0;
    maint_nxt.start = 1'b0;

    if (accept) begin
      case (sel.kind)
        K_AGE_LIMIT:  cfg_nxt.age_limit = value.age_limit.cycles;
        K_COALESCE:   cfg_nxt.coalesce_wait = value.coalesce_wait.cycles;
        K_SCRUB:      cfg_nxt.scrub_interval = value.scrub_interval.cycles;
        K_INT_ENABLE: int_enable_nxt = value.word & INT_MASK;
        K_ERR_COUNT:  log_clear = 1'b1;
        K_PART_MASK:  cfg_nxt.part_mask[unit] = value.part_mask.way_mask;
        K_BW_CTRL:    cfg_nxt.bw[unit] = bw_from_word(value.bw_ctrl);
        K_WIN_SHADOW: begin
          shadow_nxt[sel.unit] = win_write(shadow_r[sel.unit], sel.word[1:0], value);
        end
        K_MAINT: begin
          case (sel.word[2:0])
            MAINT_CMD: begin
              maint_nxt.op    = value.maint_cmd.op;
              maint_nxt.scope = value.maint_cmd.scope;
              maint_nxt.part  = value.maint_cmd.part;
              maint_nxt.start = value.maint_cmd.start;
            end
            MAINT_START_LO: maint_first_nxt.low = value.maint_addr_lo.addr;
            MAINT_START_HI: maint_first_nxt.high = value.maint_addr_hi.addr;
            MAINT_END_LO:   maint_last_nxt.low = value.maint_addr_lo.addr;
            default:        maint_last_nxt.high = value.maint_addr_hi.addr;
          endcase
        end
        K_SNAPSHOT:   snapshot_nxt = value.evt_snapshot.snapshot;
        default:      snapshot_nxt = 1'b0;
      endcase
    end

    maint_nxt.first        = maint_first_nxt;
    maint_nxt.last         = maint_last_nxt;
    cfg_nxt.ring_overwrite = overwrite_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r             <= '0;
      int_enable_r         <= '0;
      maint_r              <= '0;
      snapshot_r           <= 1'b0;
      cfg_r.ring_overwrite <= '0;
      cfg_r.age_limit      <= AGE_LIMIT_RESET;
      cfg_r.coalesce_wait  <= COALESCE_WAIT_RESET;
      cfg_r.scrub_interval <= '0;
      cfg_r.bw             <= '0;
      for (int unsigned p = 0; p < PARTS; p++) begin
        cfg_r.part_mask[p] <= '1;
      end
    end else begin
      shadow_r     <= shadow_nxt;
      int_enable_r <= int_enable_nxt;
      maint_r      <= maint_nxt;
      snapshot_r   <= snapshot_nxt;
      cfg_r        <= cfg_nxt;
    end
  end

  // ==========================================================================
  // Rings, record rings and channels
  // ==========================================================================

  hly_regs_ring u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_write        (accept),
      .i_sel          (sel),
      .i_value        (value),
      .o_rdata        (ring_rdata),
      .o_ring         (ring),
      .i_ring_prod    (i_ring_prod),
      .i_ring_cons_set(i_ring_cons_set),
      .i_ring_cons    (i_ring_cons),
      .i_ring_loss    (i_ring_loss),
      .i_ring_inflight(i_ring_inflight),
      .o_rec          (rec),
      .i_rec_prod     (i_rec_prod),
      .o_chan         (o_chan),
      .i_ch_expect    (i_ch_expect),
      .o_overwrite_nxt(overwrite_nxt),
      .o_ring_wmark   (ring_wmark),
      .o_rec_wmark    (rec_wmark)
  );

  // ==========================================================================
  // Trigger capture
  // ==========================================================================

  hly_regs_cap u_cap (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_check          (write),
      .i_write          (accept),
      .i_sel            (sel),
      .i_value          (value),
      .i_written        (written),
      .o_rdata          (cap_rdata),
      .o_trigger_refused(trigger_refused),
      .i_ring           (ring),
      .o_cap            (cap),
      .o_cap_trigger    (o_cap_trigger),
      .o_cap_free       (o_cap_free),
      .i_cap_status     (i_cap_status),
      .i_cap_lock       (i_cap_lock),
      .o_cap_miss       (o_cap_miss),
      .i_cap_missed     (i_cap_missed),
      .o_cause_miss     (cap_miss),
      .o_cause_lock     (cap_lock)
  );

  // ==========================================================================
  // Window commit
  // ==========================================================================

  // COMMIT reads as zero, so the merged value holds only the written bit
  assign commit = accept && sel.kind == K_COMMIT && value.commit.commit;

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

  // ==========================================================================
  // Error log and interrupts
  // ==========================================================================

  // The refusal enters the log in its first access cycle, so its entry can be
  // read from the third cycle after it
  assign cons_refused_log = write && cons_refused;

  assign errors = {
    hly_err_t
'{cause: ERR_CONS_REFUSED, src: ERR_SRC_W'(ERR_SRC_REGS), addr: pa_t'({addr_r, 2'b00})},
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
    reg_int_t  set;
    reg_word_t clear;
    set             = '0;
    set.err_cause   = err_cause_set;
    set.commit_done = commit_done;
    set.maint_done  = i_maint_done;
    set.ring_wmark  = ring_wmark;
    set.rec_wmark   = rec_wmark[0];
    set.rec_wmark1  = rec_wmark[1];
    set.cap_miss    = cap_miss;
    set.cap_lock    = cap_lock;
    clear           = '0;
    if (accept && sel.kind == K_INT_CAUSE) begin
      clear = written;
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
  assign o_win_shadow     = shadow_of(shadow_r);
  assign o_win_changed    = changed;
  assign o_commit_pending = pending;
  assign o_cfg            = cfg_r;
  assign o_ring           = ring;
  assign o_cap            = cap;
  assign o_maint          = maint_r;
  assign o_evt_snapshot   = snapshot_r;
  assign o_irq            = irq_r;

  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_rec_out
    assign o_rec[p] = rec_ring(rec[p]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic                          access;
  logic                          write_error;
  logic           [ WINDOWS-1:0] mode_three;
  hly_ring_cfg_t  [   RINGS-1:0] ring_kept;
  hly_chan_cfg_t  [CHANNELS-1:0] chan_kept;
  hly_maint_cmd_t                maint_kept;

  assign access      = i_apb_psel && i_apb_penable;
  assign write_error = write && error;

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      mode_three[w] = (shadow_r[w].mode == MODE_RSVD) || (active[w].mode == MODE_RSVD);
    end
  end

  // Fields after a refused write
  always_comb begin
    ring_kept = ring;
    chan_kept = o_chan;
    maint_kept = maint_r;
    maint_kept.start = 1'b0;
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (i_ring_cons_set[r]) begin
        ring_kept[r].cons = i_ring_cons[r];
      end
    end
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      chan_kept[ch].resync = 1'b0;
    end
  end

  // Handshake
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_access_r |-> access);

  a_access_in_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access |-> first_access_r || o_apb_pready);

  a_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_access_r |-> !o_apb_pready && !o_apb_pslverr && (o_apb_prdata == '0));

  a_ready_after_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && o_apb_pready |-> $past(first_access_r));

  a_quiet_without_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_apb_pready |-> !o_apb_pslverr && (o_apb_prdata == '0));

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |->
      (i_apb_paddr[APB_ADDR_W-1:2] == addr_r) && (i_apb_pwrite == write_r)
      && (!write_r || ((i_apb_pwdata == wdata_r) && (i_apb_pstrb == strb_r))));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_apb_psel, i_apb_penable}
  ));

  // Register rules
  a_no_shadow_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending |-> !(accept && sel.kind == K_WIN_SHADOW));

  a_no_mode_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_three == '0);

  logic [PARTS-1:0] bw_bad;

  always_comb begin
    for (int unsigned p = 0; p < PARTS; p++) begin
      bw_bad[p] = bw_refused(cfg_r.bw[p]);
    end
  end

  a_bw_settings_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bw_bad == '0);

  a_maint_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && maint_r.start |-> !$past(i_maint_busy));

  // A refused consumer write is in the log from the third cycle after it
  localparam int unsigned CAUSE_W = $clog2(ERR_CAUSES);

  a_cons_refusal_logged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cons_refused_log ##1 $past(i_rst_n) |-> err_cause_set[CAUSE_W'(ERR_CONS_REFUSED)]
                           ##2 log_valid && (log_count != '0));

  a_refused_write_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_error ##1 $past(i_rst_n) |->
      (shadow_r == $past(shadow_r)) && (ring == $past(ring_kept)) && (rec == $past(rec))
      && (cap == $past(cap)) && (o_chan == $past(chan_kept)) && (maint_r == $past(maint_kept))
      && (cfg_r == $past(cfg_r)) && (int_enable_r == $past(int_enable_r)) && !snapshot_r
      && !$past(commit) && !$past(log_clear));
`endif

endmodule
