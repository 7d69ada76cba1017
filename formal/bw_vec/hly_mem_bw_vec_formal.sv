// ============================================================================
// hly_mem_bw_vec_formal.sv : proof wrapper for the regulator's vectors
// ============================================================================

module hly_mem_bw_vec_formal
  import hly_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commit, free in every cycle
    input hly_bw_cfg_t [PARTS-1:0] i_bw,
    input logic                    i_commit_pending,

    // Lines at their handshakes
    input logic [PARTS-1:0] i_rd_charge,
    input logic [PARTS-1:0] i_aw_charge,
    input logic [PARTS-1:0] i_w_charge
);

  // Two spare bits, so that the reference never wraps
  localparam int unsigned SHADOW_W = BW_COUNT_W + 2;

  typedef logic signed [SHADOW_W-1:0] shadow_t;

  localparam shadow_t LINE = shadow_t'(1) <<< BW_FRAC_W;

  // ==========================================================================
  // Regulator
  // ==========================================================================

  hly_bw_vec_t vec;
  hly_bw_evt_t evt;

  hly_mem_bw u_bw (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bw            (i_bw),
      .i_commit_pending(i_commit_pending),
      .i_rd_charge     (i_rd_charge),
      .i_aw_charge     (i_aw_charge),
      .i_w_charge      (i_w_charge),
      .o_vec           (vec),
      .o_evt           (evt)
  );

  // ==========================================================================
  // Reference bucket
  // ==========================================================================

  // Refill, cap at BURST, charge of the previous cycle, floor
  function automatic shadow_t step(shadow_t count, hly_bw_cfg_t cfg, logic [1:0] lines);
    shadow_t top;
    shadow_t bottom;
    shadow_t next;
    top    = shadow_t'(cfg.burst) * LINE;
    bottom = -((shadow_t'(cfg.burst) + shadow_t'(BW_OVERSHOOT)) * LINE);
    next   = count + shadow_t'(cfg.rate);
    if (next > top) begin
      next = top;
    end
    next = next - shadow_t'(lines) * LINE;
    if (next < bottom) begin
      next = bottom;
    end
    return next;
  endfunction

  // ==========================================================================
  // History
  // ==========================================================================

  logic started_r = 1'b0;
  logic reset_r;
  logic commit_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    reset_r   <= !i_rst_n;
    commit_r  <= i_commit_pending;
  end

  // The proof starts in reset, and reset may return at any cycle
`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ==========================================================================
  // Partitions
  // ==========================================================================

  logic [PARTS-1:0] check_off;
  logic [PARTS-1:0] check_soft_hold;
  logic [PARTS-1:0] check_hard_hold;
  logic [PARTS-1:0] check_commit_hold;
  logic [PARTS-1:0] check_soft_low;
  logic [PARTS-1:0] check_hard_low;
  logic [PARTS-1:0] check_wr_low;
  logic [PARTS-1:0] check_follow;
  logic [PARTS-1:0] check_exclusive;
  logic [PARTS-1:0] check_events;
  logic             check_reset;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    shadow_t            rd_count_r;
    shadow_t            wr_count_r;
    logic               rd_charge_r;
    logic         [1:0] wr_charge_r;
    logic         [1:0] wr_lines;
    logic               rd_over;
    logic               wr_over;
    hly_bw_cfg_t        cfg_r;
    hly_bw_mode_e       mode_r;
    logic               rd_over_r;
    logic               wr_over_r;
    logic               changed_r;
    logic               live;
    logic               hold;
    logic               rd_low;
    logic               wr_low;
    logic               expect_hold;
    logic               expect_rd_low;
    logic               expect_wr_low;
    logic               vec_match;
    logic               evt_match;
    logic               is_off;
    logic               is_soft;
    logic               is_hard;

    // Legal settings only: a BW_CTRL write of MODE 3 is refused
`ifdef FORMAL
    always_comb begin
      assume (i_bw[p].mode != BW_RSVD);
    end
`endif

    assign wr_lines = {1'b0, i_aw_charge[p]} + {1'b0, i_w_charge[p]};
    assign rd_over  = (rd_count_r <= shadow_t'(0));
    assign wr_over  = (wr_count_r <= shadow_t'(0));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_count_r  <= '0;
        wr_count_r  <= '0;
        rd_charge_r <= 1'b0;
        wr_charge_r <= '0;
      end else begin
        rd_count_r  <= step(rd_count_r, i_bw[p], {1'b0, rd_charge_r});
        wr_count_r  <= step(wr_count_r, i_bw[p], wr_charge_r);
        rd_charge_r <= i_rd_charge[p];
        wr_charge_r <= wr_lines;
      end
    end

    // Previous cycle
    always_ff @(posedge i_clk) begin
      cfg_r     <= i_bw[p];
      mode_r    <= i_bw[p].mode;
      rd_over_r <= rd_over;
      wr_over_r <= wr_over;
      changed_r <= started_r && !reset_r && (i_bw[p] != cfg_r);
    end

    // Previous cycle's decode
    assign live    = started_r && !reset_r;
    assign is_off  = (mode_r == BW_OFF);
    assign is_soft = (mode_r == BW_SOFT);
    assign is_hard = (mode_r == BW_HARD);

    // Vectors of section 17.3 from the previous cycle
    assign expect_hold   = is_hard && rd_over_r && !commit_r;
    assign expect_rd_low = rd_over_r && (is_soft || (is_hard && commit_r));
    assign expect_wr_low = wr_over_r && !is_off;

    assign hold      = vec.rd_hold[p];
    assign rd_low    = vec.rd_low[p];
    assign wr_low    = vec.wr_low[p];
    assign vec_match = ({hold, rd_low, wr_low} == {expect_hold, expect_rd_low, expect_wr_low});

    // Charge registers as events
    assign evt_match = (evt.rd[p] == rd_charge_r) && (evt.wr[p] == BW_WR_CHARGE_W'(wr_charge_r));

    // Property terms
    always_comb begin
      check_off[p]         = !live || !is_off || !(hold || rd_low || wr_low);
      check_soft_hold[p]   = !live || !is_soft || !hold;
      check_hard_hold[p]   = !live || !is_hard || commit_r || (hold == rd_over_r);
      check_commit_hold[p] = !live || !commit_r || !hold;
      check_soft_low[p]    = !live || !is_soft || (rd_low == rd_over_r);
      check_hard_low[p]    = !live || !is_hard || (rd_low == (rd_over_r && commit_r));
      check_wr_low[p]      = !live || is_off || (wr_low == wr_over_r);
      check_follow[p]      = !live || !changed_r || vec_match;
      check_exclusive[p]   = !started_r || !(hold && rd_low);
      check_events[p]      = !started_r || evt_match;
    end
  end

  assign check_reset = !started_r || !reset_r || (vec == '0);

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Immediate forms for the proof
`ifdef FORMAL
  always_comb begin
    assert (check_reset);
    for (int p = 0; p < PARTS; p++) begin
      assert (check_off[p]);
      assert (check_soft_hold[p]);
      assert (check_hard_hold[p]);
      assert (check_commit_hold[p]);
      assert (check_soft_low[p]);
      assert (check_hard_low[p]);
      assert (check_wr_low[p]);
      assert (check_follow[p]);
      assert (check_exclusive[p]);
      assert (check_events[p]);
    end
  end
`else
  a_reset :
  assert property (@(posedge i_clk) check_reset);

  a_off :
  assert property (@(posedge i_clk) &check_off);

  a_soft_hold :
  assert property (@(posedge i_clk) &check_soft_hold);

  a_hard_hold :
  assert property (@(posedge i_clk) &check_hard_hold);

  a_commit_hold :
  assert property (@(posedge i_clk) &check_commit_hold);

  a_soft_low :
  assert property (@(posedge i_clk) &check_soft_low);

  a_hard_low :
  assert property (@(posedge i_clk) &check_hard_low);

  a_wr_low :
  assert property (@(posedge i_clk) &check_wr_low);

  a_follow :
  assert property (@(posedge i_clk) &check_follow);

  a_exclusive :
  assert property (@(posedge i_clk) &check_exclusive);

  a_events :
  assert property (@(posedge i_clk) &check_events);
`endif

  // ==========================================================================
  // Reach
  // ==========================================================================

`ifdef COVER
  logic deep_seen_r = 1'b0;
  logic hold_r;

  always_ff @(posedge i_clk) begin
    hold_r <= vec.rd_hold[0];
    if (!i_rst_n) begin
      deep_seen_r <= 1'b0;
    end else if (g_part[0].rd_count_r <= -(shadow_t'(BW_OVERSHOOT + 1) * LINE)) begin
      deep_seen_r <= 1'b1;
    end
  end

  always_comb begin
    if (g_part[0].live) begin
      cover (hold_r && !vec.rd_hold[0] && g_part[0].is_hard && !commit_r);
      cover (deep_seen_r && hold_r && !vec.rd_hold[0] && g_part[0].is_hard &&
             !commit_r && (g_part[0].cfg_r.rate == BW_RATE_W'(1)));
      cover (vec.rd_low[0] && g_part[0].is_hard);
      cover (vec.wr_low[0] && g_part[0].is_hard && (g_part[0].wr_count_r < -LINE));
      cover (g_part[0].changed_r && vec.rd_hold[0] && (g_part[0].cfg_r.mode == BW_HARD));
      cover (vec.rd_hold[1] && !vec.rd_hold[0] && g_part[0].is_hard);
    end
  end
`endif

endmodule
