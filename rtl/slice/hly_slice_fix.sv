// ============================================================================
// hly_slice_fix.sv : queue of correction writes and held sets
// ============================================================================

module hly_slice_fix
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned ENTRY_W = 25
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_push,
    input  fix_t                               i_fix,
    input  logic  [     WAYS-1:0][ENTRY_W-1:0] i_tag_row,
    input  line_t                              i_data,
    output logic                               o_valid,
    output fix_t                               o_head,
    output logic  [     WAYS-1:0][ENTRY_W-1:0] o_head_tag_row,
    output line_t                              o_head_data,
    input  logic                               i_take,
    input  logic                               i_done,
    output logic  [FIX_DEPTH-1:0]              o_hold_valid,
    output la_t                                o_hold_la     [FIX_DEPTH],
    output logic  [    FIX_W-1:0]              o_free_count
);

  localparam int unsigned PTR_W = $clog2(FIX_DEPTH);

  logic  [FIX_DEPTH-1:0]              valid_r;
  logic  [FIX_DEPTH-1:0]              valid_nxt;
  fix_t                               fix_r     [FIX_DEPTH];
  logic  [     WAYS-1:0][ENTRY_W-1:0] row_r     [FIX_DEPTH];
  line_t                              data_r    [FIX_DEPTH];
  logic  [    PTR_W-1:0]              rd_ptr_r;
  logic  [    PTR_W-1:0]              wr_ptr_r;
  logic                               issued_r;
  logic                               store;

  // Room reserved at issue
  assign store = i_push;

  always_comb begin
    o_free_count = FIX_W'(FIX_DEPTH);
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      o_free_count -= FIX_W'(valid_r[idx]);
    end
  end

  always_comb begin
    valid_nxt = valid_r;
    if (i_done) begin
      valid_nxt[rd_ptr_r] = 1'b0;
    end
    if (store) begin
      valid_nxt[wr_ptr_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      issued_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      if (i_done) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
      if (store) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end
      if (i_take) begin
        issued_r <= 1'b1;
      end else if (i_done) begin
        issued_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      fix_r[wr_ptr_r]  <= i_fix;
      row_r[wr_ptr_r]  <= i_tag_row;
      data_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_valid        = valid_r[rd_ptr_r] && !issued_r;
  assign o_head         = fix_r[rd_ptr_r];
  assign o_head_tag_row = row_r[rd_ptr_r];
  assign o_head_data    = data_r[rd_ptr_r];
  assign o_hold_valid   = valid_r;

  always_comb begin
    for (int unsigned idx = 0; idx < FIX_DEPTH; idx++) begin
      o_hold_la[idx] = fix_r[idx].la;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

  a_done_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> issued_r && !i_take);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[wr_ptr_r]);
`endif

endmodule
