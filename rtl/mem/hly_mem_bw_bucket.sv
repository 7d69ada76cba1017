// ============================================================================
// hly_mem_bw_bucket.sv : token bucket of one partition and direction
// ============================================================================

module hly_mem_bw_bucket
  import hly_pkg::*;
#(
    parameter  int unsigned COUNT_W   = BW_COUNT_W,
    parameter  int unsigned FRAC_W    = BW_FRAC_W,
    parameter  int unsigned RATE_W    = BW_RATE_W,
    parameter  int unsigned BURST_W   = BW_BURST_W,
    parameter  int unsigned OVERSHOOT = BW_OVERSHOOT,
    parameter  int unsigned CHARGES   = 2,
    localparam int unsigned LINES_W   = $clog2(CHARGES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic [ RATE_W-1:0] i_rate,
    input logic [BURST_W-1:0] i_burst,

    // One line per set bit, at its handshake
    input logic [CHARGES-1:0] i_charge,

    output logic                       o_over,
    output logic signed [COUNT_W-1:0]  o_count,
    output logic        [LINES_W-1:0]  o_lines
);

  typedef logic signed [COUNT_W-1:0] count_t;

  logic   [CHARGES-1:0] charge_r;
  logic   [LINES_W-1:0] lines;
  logic   [  BURST_W:0] floor_lines;
  count_t               count_r;
  count_t               count_nxt;
  count_t               top;
  count_t               bottom;
  count_t               filled;
  count_t               capped;
  count_t               drawn;

  // ==========================================================================
  // Charges of the previous cycle
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
    end else begin
      charge_r <= i_charge;
    end
  end

  always_comb begin
    lines = '0;
    for (int unsigned idx = 0; idx < CHARGES; idx++) begin
      lines += LINES_W'(charge_r[idx]);
    end
  end

  // ==========================================================================
  // Refill, cap, charge and floor
  // ==========================================================================

  assign floor_lines = {1'b0, i_burst} + (BURST_W + 1)'(OVERSHOOT);
  assign top         = count_t'({i_burst, {FRAC_W{1'b0}}});
  assign bottom      = -count_t'({floor_lines, {FRAC_W{1'b0}}});
  assign filled      = count_r + count_t'(i_rate);
  assign capped      = (filled > top) ? top : filled;
  assign drawn       = capped - count_t'({lines, {FRAC_W{1'b0}}});
  assign count_nxt   = (drawn < bottom) ? bottom : drawn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_over  = (count_r <= count_t'(0));
  assign o_count = count_r;
  assign o_lines = lines;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (RATE_W <= FRAC_W && COUNT_W >= BURST_W + FRAC_W + 2 && OVERSHOOT + CHARGES < (1 << BURST_W))
    else $fatal(1, "hly_mem_bw_bucket: widths too small for the refill, floor or charges");
  end

  a_count_at_most_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> count_r <= $past(top));

  a_count_at_least_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> count_r >= $past(bottom));

  // Without charges the count grows by RATE until it reaches BURST, unless a
  // smaller BURST has raised the floor above it
  a_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $past(charge_r == '0 && filled <= top && filled >= bottom) |->
      count_r == $past(filled));

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && $past(charge_r == '0 && filled >= top) |-> count_r == $past(top));
`endif

endmodule
