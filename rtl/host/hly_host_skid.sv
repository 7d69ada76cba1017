// ============================================================================
// hly_host_skid.sv : two-entry register slice with a flopped ready
// ============================================================================

module hly_host_skid #(
    parameter type T = logic [7:0]
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_valid,
    input  T     i_data,
    output logic o_ready,

    output logic o_valid,
    output T     o_data,
    input  logic i_ready,

    output logic o_spare_valid,
    output T     o_spare_data
);

  logic head_valid_r;
  logic head_valid_nxt;
  T     head_r;
  logic spare_valid_r;
  logic spare_valid_nxt;
  T     spare_r;
  logic take;
  logic head_free;

  // The spare entry catches the transfer of a cycle in which the head is
  // stalled, so ready depends only on the spare flop.
  assign o_ready         = !spare_valid_r;
  assign take            = i_valid && o_ready;
  assign head_free       = !head_valid_r || i_ready;

  assign head_valid_nxt  = spare_valid_r || take || !head_free;
  assign spare_valid_nxt = (spare_valid_r && !head_free) || (take && !head_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      head_valid_r  <= head_valid_nxt;
      spare_valid_r <= spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free && spare_valid_r) begin
      head_r <= spare_r;
    end else if (head_free && take) begin
      head_r <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && !head_free) begin
      spare_r <= i_data;
    end
  end

  assign o_valid       = head_valid_r;
  assign o_data        = head_r;
  assign o_spare_valid = spare_valid_r;
  assign o_spare_data  = spare_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 $past(i_rst_n) |-> o_valid && $stable(o_data));

  a_spare_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spare_valid |-> o_valid);

  a_no_take_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_spare_valid |-> !take);

  a_spare_moves_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_spare_valid && i_ready ##1 $past(i_rst_n) |-> o_valid && (o_data == $past(o_spare_data)));
`endif

endmodule
