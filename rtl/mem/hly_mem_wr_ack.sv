// ============================================================================
// hly_mem_wr_ack.sv : write-back acknowledgements to the slices
// ============================================================================

module hly_mem_wr_ack
  import hly_pkg::*;
  import hly_mem_pkg::*;
#(
    parameter  int unsigned NS   = 4,
    localparam int unsigned SL_W = (NS > 1) ? $clog2(NS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write-back burst B
    input logic                                  i_b_valid,
    input logic                                  i_b_err,
    input pos_vec_t                              i_b_lines,
    input logic     [BLOCK_LINES-1:0][ SL_W-1:0] i_b_slice,
    input logic     [BLOCK_LINES-1:0][WBB_W-1:0] i_b_wbb,

    // Acks to the slices
    output logic        [NS-1:0] o_wr_ack_valid,
    output hly_wr_ack_t [NS-1:0] o_wr_ack
);

  // One ack bit per entry
  logic        [NS-1:0][WBB_ENTRIES-1:0] ack_pend_r;
  logic        [NS-1:0][WBB_ENTRIES-1:0] ack_pend_nxt;
  logic        [NS-1:0][WBB_ENTRIES-1:0] ack_err_r;
  logic        [NS-1:0][WBB_ENTRIES-1:0] ack_err_nxt;
  logic        [NS-1:0][WBB_ENTRIES-1:0] ack_set;
  logic        [NS-1:0]                  ack_valid_r;
  hly_wr_ack_t [NS-1:0]                  ack_r;
  hly_wr_ack_t [NS-1:0]                  ack_nxt;

  always_comb begin
    ack_set = '0;
    if (i_b_valid) begin
      for (int unsigned pos = 0; pos < BLOCK_LINES; pos++) begin
        if (i_b_lines[pos]) begin
          ack_set[i_b_slice[pos]][i_b_wbb[pos]] = 1'b1;
        end
      end
    end
    for (int unsigned slc = 0; slc < NS; slc++) begin
      ack_nxt[slc]      = '0;
      ack_pend_nxt[slc] = ack_pend_r[slc];
      ack_err_nxt[slc]  = ack_err_r[slc];
      for (int idx = WBB_ENTRIES - 1; idx >= 0; idx--) begin
        if (ack_pend_r[slc][idx]) begin
          ack_nxt[slc].id  = WBB_W'(idx);
          ack_nxt[slc].err = ack_err_r[slc][idx];
        end
      end
      if (ack_pend_r[slc] != '0) begin
        ack_pend_nxt[slc][ack_nxt[slc].id] = 1'b0;
      end
      ack_pend_nxt[slc] |= ack_set[slc];
      for (int unsigned idx = 0; idx < WBB_ENTRIES; idx++) begin
        if (ack_set[slc][idx]) begin
          ack_err_nxt[slc][idx] = i_b_err;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_pend_r  <= '0;
      ack_valid_r <= '0;
    end else begin
      ack_pend_r <= ack_pend_nxt;
      for (int unsigned slc = 0; slc < NS; slc++) begin
        ack_valid_r[slc] <= (ack_pend_r[slc] != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ack_err_r <= ack_err_nxt;
    ack_r     <= ack_nxt;
  end

  assign o_wr_ack_valid = ack_valid_r;
  assign o_wr_ack       = ack_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ack_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ack_set & ack_pend_r) == '0);

  for (genvar pos = 0; pos < BLOCK_LINES; pos++) begin : g_line_check
    a_slice_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid && i_b_lines[pos] |-> int'(i_b_slice[pos]) < NS);
  end
`endif

endmodule
