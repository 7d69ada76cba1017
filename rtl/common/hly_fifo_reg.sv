// ============================================================================
// hly_fifo_reg.sv : flop FIFO with a registered head
// ============================================================================

module hly_fifo_reg #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push_valid,
    input  T                           i_push_data,
    output logic                       o_push_ready,
    output logic                       o_pop_valid,
    output T                           o_pop_data,
    input  logic                       i_pop_ready,
    output logic                       o_next_valid,
    output T                           o_next_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned BODY_CNT_W = $clog2(DEPTH);

  typedef logic [CNT_W-1:0] cnt_t;

  logic                  head_valid_r;
  logic                  head_valid_nxt;
  T                      head_r;
  T                      head_nxt;
  logic                  head_load;

  logic                  body_push;
  logic                  body_push_ready;
  logic                  body_valid;
  T                      body_head;
  logic                  body_pop;
  logic [BODY_CNT_W-1:0] body_count;

  // ==========================================================================
  // Head register
  // ==========================================================================

  assign o_push_ready = (o_count != cnt_t'(DEPTH));
  assign head_load    = !head_valid_r || i_pop_ready;
  assign body_pop     = head_load && body_valid;
  assign body_push    = i_push_valid && o_push_ready && !(head_load && !body_valid);

  // Head loads from body first
  always_comb begin
    head_valid_nxt = head_valid_r && !i_pop_ready;
    head_nxt       = head_r;
    if (head_load && body_valid) begin
      head_valid_nxt = 1'b1;
      head_nxt       = body_head;
    end else if (head_load && i_push_valid && o_push_ready) begin
      head_valid_nxt = 1'b1;
      head_nxt       = i_push_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= head_nxt;
    end
  end

  // ==========================================================================
  // Body
  // ==========================================================================

  hly_fifo #(
      .T     (T),
      .DEPTH (DEPTH - 1),
      .BYPASS(1'b0)
  ) u_body (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(body_push),
      .i_push_data (i_push_data),
      .o_push_ready(body_push_ready),
      .o_pop_valid (body_valid),
      .o_pop_data  (body_head),
      .i_pop_ready (body_pop),
      .o_count     (body_count)
  );

  assign o_pop_valid  = head_valid_r;
  assign o_pop_data   = head_r;
  assign o_next_valid = head_valid_nxt;
  assign o_next_data  = head_nxt;
  assign o_count      = cnt_t'(head_valid_r) + cnt_t'(body_count);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "hly_fifo_reg: DEPTH must be at least 2");
  end

  a_body_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_valid |-> head_valid_r);

  a_body_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_push |-> body_push_ready);

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready ##1 $past(i_rst_n) |-> o_pop_valid && $stable(o_pop_data));
`endif

endmodule
