// ============================================================================
// hly_xbar_queue.sv : slice queue of one class with write data
// ============================================================================

module hly_xbar_queue #(
    parameter type         CMD_T       = logic [7:0],
    parameter type         WDATA_T     = logic [7:0],
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned WDATA_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push, with write line
    input  logic   i_push,
    input  logic   i_push_data,
    input  CMD_T   i_cmd,
    input  WDATA_T i_wdata,
    output logic   o_avail,
    output logic   o_data_avail,

    // Head, with write line
    output logic   o_valid,
    output CMD_T   o_cmd,
    output WDATA_T o_wdata,
    input  logic   i_pop,
    input  logic   i_pop_data
);

  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DCNT_W = $clog2(WDATA_DEPTH + 1);

  logic              cmd_push_ready;
  logic [QCNT_W-1:0] cmd_credits;
  logic [QCNT_W-1:0] cmd_count;
  logic              data_push_ready;
  logic              data_valid;
  logic [DCNT_W-1:0] data_credits;
  logic [DCNT_W-1:0] data_count;

  // ==========================================================================
  // Commands
  // ==========================================================================

  hly_credit #(
      .MAX(QUEUE_DEPTH)
  ) u_cmd_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_push),
      .i_give (i_pop),
      .o_avail(o_avail),
      .o_count(cmd_credits)
  );

  hly_fifo_reg #(
      .T    (CMD_T),
      .DEPTH(QUEUE_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push),
      .i_push_data (i_cmd),
      .o_push_ready(cmd_push_ready),
      .o_pop_valid (o_valid),
      .o_pop_data  (o_cmd),
      .i_pop_ready (i_pop),
      .o_next_valid(),
      .o_next_data (),
      .o_count     (cmd_count)
  );

  // ==========================================================================
  // Write data
  // ==========================================================================

  // Two entries cover the credit loop, so writes to one slice still go one a cycle.
  hly_credit #(
      .MAX(WDATA_DEPTH)
  ) u_data_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (i_push_data),
      .i_give (i_pop_data),
      .o_avail(o_data_avail),
      .o_count(data_credits)
  );

  hly_fifo #(
      .T     (WDATA_T),
      .DEPTH (WDATA_DEPTH),
      .BYPASS(1'b0)
  ) u_data_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_data),
      .i_push_data (i_wdata),
      .o_push_ready(data_push_ready),
      .o_pop_valid (data_valid),
      .o_pop_data  (o_wdata),
      .i_pop_ready (i_pop_data),
      .o_count     (data_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Credits mirror the queues
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> cmd_push_ready);

  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_data |-> data_push_ready && i_push);

  a_cmd_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cmd_credits) + 32'(cmd_count) == QUEUE_DEPTH);

  a_data_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(data_credits) + 32'(data_count) == WDATA_DEPTH);

  // Write data at the head
  a_data_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_data |-> i_pop && data_valid);

  a_data_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(data_count) <= int'(cmd_count));
`endif

endmodule
