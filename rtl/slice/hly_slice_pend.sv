// ============================================================================
// hly_slice_pend.sv : pending buffer for parked requests
// ============================================================================

module hly_slice_pend
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_park,
    input  req_hdr_t             i_park_hdr,
    output pend_id_t             o_park_id,
    input  logic                 i_wr,
    input  pend_id_t             i_wr_id,
    input  payload_t             i_wr_payload,
    input  pend_vec_t            i_free,
    input  pend_id_t             i_hdr_id,
    input  logic                 i_rd,
    input  pend_id_t             i_rd_id,
    output req_hdr_t             o_rd_hdr,
    output payload_t             o_rd_payload,
    output logic      [PEND_W:0] o_free_count
);

  pend_vec_t valid_r;
  pend_vec_t valid_nxt;
  req_hdr_t  hdr_r     [PEND_ENTRIES];

  // ==========================================================================
  // Free entry and count
  // ==========================================================================

  always_comb begin
    o_park_id    = '0;
    o_free_count = '0;
    for (int idx = PEND_ENTRIES - 1; idx >= 0; idx--) begin
      if (!valid_r[idx]) begin
        o_park_id = PEND_W'(idx);
      end
    end
    for (int unsigned idx = 0; idx < PEND_ENTRIES; idx++) begin
      o_free_count += (PEND_W + 1)'(!valid_r[idx]);
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  always_comb begin
    valid_nxt = valid_r & ~i_free;
    if (i_park) begin
      valid_nxt[o_park_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_park) begin
      hdr_r[o_park_id] <= i_park_hdr;
    end
  end

  assign o_rd_hdr = hdr_r[i_hdr_id];

  // Payload a cycle later
  hly_rf_1r1w #(
      .WIDTH   ($bits(payload_t)),
      .DEPTH   (PEND_ENTRIES),
      .READ_LAT(1)
  ) u_payload (
      .i_clk  (i_clk),
      .i_re   (i_rd),
      .i_raddr(i_rd_id),
      .o_rdata(o_rd_payload),
      .i_we   (i_wr),
      .i_waddr(i_wr_id),
      .i_wdata(i_wr_payload),
      .i_wmask('1)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_park_needs_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park |-> !valid_r[o_park_id]);

  a_free_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~valid_r) == '0);

  a_write_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> valid_r[i_wr_id]);

  a_read_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> valid_r[i_rd_id]);

  a_no_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd && i_wr |-> i_rd_id != i_wr_id);
`endif

endmodule
