// ============================================================================
// hly_mem_bw_formal.sv : proof wrapper for the bandwidth bucket
// ============================================================================

module hly_mem_bw_formal #(
    parameter int unsigned COUNT_W   = 7,
    parameter int unsigned FRAC_W    = 2,
    parameter int unsigned RATE_W    = 2,
    parameter int unsigned BURST_W   = 3,
    parameter int unsigned OVERSHOOT = 5,
    parameter int unsigned PIPE      = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings, free in every cycle
    input logic [ RATE_W-1:0] i_rate,
    input logic [BURST_W-1:0] i_burst,

    // Charges of the free bucket
    input logic [1:0] i_charge,

    // Sources of the held bucket: a read leaves its source, or is charged
    input logic i_issue,
    input logic i_take
);

  localparam int unsigned PIPE_W = $clog2(PIPE + 1);

  typedef logic signed [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Buckets
  // ==========================================================================

  logic         free_over;
  count_t       free_count;
  logic [1:0]   free_lines;
  logic         held_over;
  count_t       held_count;
  logic [1:0]   held_lines;
  logic         hold_r;
  logic [PIPE_W-1:0] inflight_r;
  logic         issue;
  logic         take;

  hly_mem_bw_bucket #(
      .COUNT_W  (COUNT_W),
      .FRAC_W   (FRAC_W),
      .RATE_W   (RATE_W),
      .BURST_W  (BURST_W),
      .OVERSHOOT(OVERSHOOT),
      .CHARGES  (2)
  ) u_free (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rate  (i_rate),
      .i_burst (i_burst),
      .i_charge(i_charge),
      .o_over  (free_over),
      .o_count (free_count),
      .o_lines (free_lines)
  );

  // Hard mode with no commit pending: the hold is the registered over flag, and
  // at most PIPE reads are past their source and not yet charged
  assign issue = i_issue && !hold_r && (inflight_r < PIPE_W'(PIPE));
  assign take  = i_take && (inflight_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      inflight_r <= '0;
    end else begin
      hold_r     <= held_over;
      inflight_r <= inflight_r + PIPE_W'(issue) - PIPE_W'(take);
    end
  end

  hly_mem_bw_bucket #(
      .COUNT_W  (COUNT_W),
      .FRAC_W   (FRAC_W),
      .RATE_W   (RATE_W),
      .BURST_W  (BURST_W),
      .OVERSHOOT(OVERSHOOT),
      .CHARGES  (2)
  ) u_held (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_rate  (i_rate),
      .i_burst (i_burst),
      .i_charge({1'b0, take}),
      .o_over  (held_over),
      .o_count (held_count),
      .o_lines (held_lines)
  );

  // ==========================================================================
  // Reference and previous settings
  // ==========================================================================

  logic       started_r = 1'b0;
  logic       past_r;
  logic [1:0] ref_charge_r;
  count_t     ref_count_r;
  count_t     past_top_r;
  count_t     past_bottom_r;
  count_t     past_filled_r;
  logic       past_quiet_r;

  function automatic count_t lines_units(int unsigned lines);
    return count_t'(lines) <<< FRAC_W;
  endfunction

  function automatic count_t top_of(logic [BURST_W-1:0] burst);
    return lines_units(int'(burst));
  endfunction

  function automatic count_t bottom_of(logic [BURST_W-1:0] burst);
    return -lines_units(int'(burst) + OVERSHOOT);
  endfunction

  // Spec order: refill, cap at BURST, charge, floor
  function automatic count_t step(count_t count, logic [RATE_W-1:0] rate, logic [BURST_W-1:0] burst,
                                  logic [1:0] charge);
    count_t next;
    next = count + count_t'(rate);
    if (next > top_of(burst)) begin
      next = top_of(burst);
    end
    next = next - lines_units(int'(charge[0]) + int'(charge[1]));
    if (next < bottom_of(burst)) begin
      next = bottom_of(burst);
    end
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      past_r       <= 1'b0;
      ref_charge_r <= '0;
      ref_count_r  <= '0;
    end else begin
      past_r       <= 1'b1;
      ref_charge_r <= i_charge;
      ref_count_r  <= step(ref_count_r, i_rate, i_burst, ref_charge_r);
    end
    past_top_r    <= top_of(i_burst);
    past_bottom_r <= bottom_of(i_burst);
    past_filled_r <= free_count + count_t'(i_rate);
    past_quiet_r  <= (free_lines == '0);
  end

  // The proof starts in reset and stays out of it
`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == started_r);
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic check_reference;
  logic check_cap;
  logic check_floor;
  logic check_refill;
  logic check_saturate;
  logic check_overshoot;
  logic check_held_cap;

  always_comb begin
    check_reference = (free_count == ref_count_r);
    check_cap       = !past_r || (free_count <= past_top_r);
    check_floor     = !past_r || (free_count >= past_bottom_r);
    check_refill    = !past_r || !past_quiet_r || (past_filled_r > past_top_r) ||
        (past_filled_r < past_bottom_r) || (free_count == past_filled_r);
    check_saturate  = !past_r || !past_quiet_r || (past_filled_r < past_top_r) ||
        (free_count == past_top_r);
    check_overshoot = (held_count >= -lines_units(OVERSHOOT));
    check_held_cap  = !past_r || (held_count <= past_top_r);
  end

  // Immediate forms for the proof
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (check_reference);
      assert (check_cap);
      assert (check_floor);
      assert (check_refill);
      assert (check_saturate);
      assert (check_overshoot);
      assert (check_held_cap);
    end
  end
`else
  a_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_reference);

  a_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_cap);

  a_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_floor);

  a_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_refill);

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_saturate);

  a_overshoot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_overshoot);

  a_held_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_held_cap);
`endif

endmodule
