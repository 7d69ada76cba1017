// ============================================================================
// hly_host_mux.sv : two-way round-robin merge into a register
// ============================================================================

module hly_host_mux #(
    parameter type T = logic [7:0]
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_a_valid,
    input  logic i_a_hold,
    input  T     i_a_data,
    output logic o_a_ready,

    input  logic i_b_valid,
    input  logic i_b_hold,
    input  T     i_b_data,
    output logic o_b_ready,

    output logic o_valid,
    output T     o_data,
    input  logic i_ready
);

  logic valid_r;
  logic prefer_a_r;
  logic load_ok;
  logic a_open;
  logic b_open;
  logic grant_a;
  logic grant_b;

  assign a_open    = i_a_valid && !i_a_hold;
  assign b_open    = i_b_valid && !i_b_hold;
  assign load_ok   = !valid_r || i_ready;
  assign grant_a   = a_open && (!b_open || prefer_a_r);
  assign grant_b   = b_open && !grant_a;
  assign o_a_ready = load_ok && grant_a;
  assign o_b_ready = load_ok && grant_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      prefer_a_r <= 1'b1;
    end else begin
      if (load_ok) begin
        valid_r <= grant_a || grant_b;
      end
      if (load_ok && (grant_a || grant_b)) begin
        prefer_a_r <= grant_b;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_ok && (grant_a || grant_b)) begin
      o_data <= grant_a ? i_a_data : i_b_data;
    end
  end

  assign o_valid = valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 $past(i_rst_n) |-> o_valid && $stable(o_data));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_a_ready && o_b_ready));

  a_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_a_ready && i_a_hold) && !(o_b_ready && i_b_hold));

  a_a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_a_valid && !o_a_ready ##1 $past(i_rst_n) |-> i_a_valid);

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid && !o_b_ready ##1 $past(i_rst_n) |-> i_b_valid);
`endif

endmodule
