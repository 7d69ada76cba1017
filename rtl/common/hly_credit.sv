// ============================================================================
// hly_credit.sv : credit counter starting full
// ============================================================================

module hly_credit #(
    parameter int unsigned MAX = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_take,
    input  logic                     i_give,
    output logic                     o_avail,
    output logic [$clog2(MAX+1)-1:0] o_count
);

  localparam int unsigned CNT_W = $clog2(MAX + 1);

  typedef logic [CNT_W-1:0] cnt_t;

  cnt_t count_r;
  cnt_t count_nxt;

  always_comb begin
    count_nxt = count_r;
    if (i_take && !i_give) begin
      count_nxt = count_r - cnt_t'(1);
    end else if (i_give && !i_take) begin
      count_nxt = count_r + cnt_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= cnt_t'(MAX);
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_avail = (count_r != '0);
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_take_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);

  a_no_give_past_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_give && !i_take |-> count_r != cnt_t'(MAX));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= int'(MAX));
`endif

endmodule
