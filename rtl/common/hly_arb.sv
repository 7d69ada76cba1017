// ============================================================================
// hly_arb.sv : two-group round-robin arbiter with ageing
// ============================================================================

module hly_arb
  import hly_pkg::*;
#(
    parameter int unsigned N = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic [                N-1:0] i_req,
    input  logic [                N-1:0] i_iso,
    input  logic [                N-1:0] i_low,
    input  age_t                         i_age_limit,
    input  logic                         i_take,
    output logic [                N-1:0] o_gnt,
    output logic [$clog2(N>1?N : 2)-1:0] o_gnt_idx
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

  typedef logic [N-1:0] vec_t;

  age_t age_r          [N];
  age_t age_nxt        [N];
  age_t age_step       [N];
  vec_t upper_mask_r;
  vec_t upper_mask_nxt;
  vec_t lower_mask_r;
  vec_t lower_mask_nxt;
  vec_t lowest_mask_r;
  vec_t lowest_mask_nxt;
  vec_t aged_r;
  vec_t aged_nxt;

  vec_t upper_req;
  vec_t lower_req;
  vec_t lowest_req;
  logic upper_any;
  logic lower_any;
  vec_t upper_gnt;
  vec_t lower_gnt;
  vec_t lowest_gnt;

  function automatic vec_t lowest_one(vec_t bits);
    return bits & (~bits + vec_t'(1));
  endfunction

  // Round-robin pick
  function automatic vec_t rr_pick(vec_t req, vec_t mask);
    vec_t masked;
    masked = req & mask;
    return (masked != '0) ? lowest_one(masked) : lowest_one(req);
  endfunction

  // Positions above the winner
  function automatic vec_t above(vec_t gnt);
    return ~(gnt | (gnt - vec_t'(1)));
  endfunction

  // ==========================================================================
  // Groups and grant
  // ==========================================================================

  // An over-budget request stays in the lowest group until it ages, even when
  // it is isochronous
  assign upper_req  = i_req & ((i_iso & ~i_low) | aged_r);
  assign lowest_req = i_req & i_low & ~aged_r;
  assign lower_req  = i_req & ~upper_req & ~lowest_req;
  assign upper_any  = (upper_req != '0);
  assign lower_any  = (lower_req != '0);
  assign upper_gnt  = rr_pick(upper_req, upper_mask_r);
  assign lower_gnt  = rr_pick(lower_req, lower_mask_r);
  assign lowest_gnt = rr_pick(lowest_req, lowest_mask_r);
  assign o_gnt      = upper_any ? upper_gnt : (lower_any ? lower_gnt : lowest_gnt);

  always_comb begin
    o_gnt_idx = '0;
    for (int unsigned idx = 0; idx < N; idx++) begin
      if (o_gnt[idx]) begin
        o_gnt_idx |= IDX_W'(idx);
      end
    end
  end

  // ==========================================================================
  // Pointers and ages
  // ==========================================================================

  always_comb begin
    upper_mask_nxt  = upper_mask_r;
    lower_mask_nxt  = lower_mask_r;
    lowest_mask_nxt = lowest_mask_r;
    if (i_take && upper_any) begin
      upper_mask_nxt = above(o_gnt);
    end
    if (i_take && !upper_any && lower_any) begin
      lower_mask_nxt = above(o_gnt);
    end
    if (i_take && !upper_any && !lower_any) begin
      lowest_mask_nxt = above(o_gnt);
    end
  end

  // An age restarts when its request is taken or withdrawn. The aged flags are
  // registered to keep the limit off the grant path, so a new limit acts a cycle later.
  always_comb begin
    for (int unsigned idx = 0; idx < N; idx++) begin
      age_step[idx] = (age_r[idx] == '1) ? age_r[idx] : age_r[idx] + age_t'(1);
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < N; idx++) begin
      if (!i_req[idx] || (i_take && o_gnt[idx])) begin
        age_nxt[idx]  = '0;
        aged_nxt[idx] = (i_age_limit == '0);
      end else begin
        age_nxt[idx]  = age_step[idx];
        aged_nxt[idx] = (age_step[idx] >= i_age_limit);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_mask_r  <= '0;
      lower_mask_r  <= '0;
      lowest_mask_r <= '0;
      aged_r        <= '0;
      for (int unsigned idx = 0; idx < N; idx++) begin
        age_r[idx] <= '0;
      end
    end else begin
      upper_mask_r  <= upper_mask_nxt;
      lower_mask_r  <= lower_mask_nxt;
      lowest_mask_r <= lowest_mask_nxt;
      aged_r        <= aged_nxt;
      for (int unsigned idx = 0; idx < N; idx++) begin
        age_r[idx] <= age_nxt[idx];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);

  a_grant_when_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_gnt != '0));

  // Upper group from the ports and the aged flags
  vec_t upper_check;

  assign upper_check = (i_iso & ~i_low) | aged_r;

  a_iso_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req & upper_check) != '0 |-> (o_gnt & ~upper_check) == '0);

  c_iso_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_req & ~upper_check) != '0) && ((o_gnt & upper_check) != '0));

  a_lowest_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_gnt & lowest_req) != '0 |-> !upper_any && !lower_any);

  a_take_needs_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> (o_gnt != '0));

  age_t limit_past_r;
  vec_t aged_check;

  always_ff @(posedge i_clk) begin
    limit_past_r <= i_age_limit;
  end

  always_comb begin
    for (int unsigned idx = 0; idx < N; idx++) begin
      aged_check[idx] = (age_r[idx] >= limit_past_r);
    end
  end

  a_aged_matches_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> aged_r == aged_check);

  a_index_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt != '0) |-> o_gnt[o_gnt_idx]);
`endif

endmodule
