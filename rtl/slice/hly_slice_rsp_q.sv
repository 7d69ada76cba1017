// ============================================================================
// hly_slice_rsp_q.sv : slice response queue
// ============================================================================

module hly_slice_rsp_q
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_push,
    input  hly_rsp_t                           i_rsp,
    output logic                               o_rsp_valid,
    output hly_rsp_t                           o_rsp,
    input  logic                               i_rsp_ready,
    output logic     [$clog2(RSP_DEPTH+1)-1:0] o_count
);

  localparam int unsigned HALF_W = $clog2(RSP_DEPTH / 2 + 1);

  logic                  push_ready;
  logic                  mid_valid;
  hly_rsp_t              mid;
  logic                  mid_ready;
  logic     [HALF_W-1:0] count_in;
  logic     [HALF_W-1:0] count_out;

  // Slots are reserved at issue, so a push always finds room. The queue is
  // two halves in a row because synthesis takes no flop array over 4,096 bits.
  hly_fifo #(
      .T     (hly_rsp_t),
      .DEPTH (RSP_DEPTH / 2),
      .BYPASS(1'b1)
  ) u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push),
      .i_push_data (i_rsp),
      .o_push_ready(push_ready),
      .o_pop_valid (mid_valid),
      .o_pop_data  (mid),
      .i_pop_ready (mid_ready),
      .o_count     (count_in)
  );

  hly_fifo #(
      .T     (hly_rsp_t),
      .DEPTH (RSP_DEPTH / 2),
      .BYPASS(1'b1)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(mid_valid),
      .i_push_data (mid),
      .o_push_ready(mid_ready),
      .o_pop_valid (o_rsp_valid),
      .o_pop_data  (o_rsp),
      .i_pop_ready (i_rsp_ready),
      .o_count     (count_out)
  );

  assign o_count = count_in + count_out;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> push_ready);

  a_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready ##1 $past(i_rst_n) |-> o_rsp_valid && $stable(o_rsp));
`endif

endmodule
