// ============================================================================
// hly_mem_port.sv : AXI4 memory port for slices and uncached streams
// ============================================================================

module hly_mem_port
  import hly_pkg::*;
  import hly_mem_pkg::*;
#(
    parameter int unsigned PORT_ID   = 0,
    parameter int unsigned NS        = 4,
    parameter int unsigned SLOTS     = 8,
    parameter int unsigned UNC_DEPTH = 16
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input hly_mem_cfg_t i_cfg,
    input logic         i_commit_pending,

    // Served slices
    input  logic        [NS-1:0] i_rd_valid,
    input  hly_mem_rd_t [NS-1:0] i_rd,
    output logic        [NS-1:0] o_rd_ready,
    output logic        [NS-1:0] o_fill_valid,
    output hly_fill_t   [NS-1:0] o_fill,
    input  logic        [NS-1:0] i_wr_valid,
    input  hly_mem_wr_t [NS-1:0] i_wr,
    output logic        [NS-1:0] o_wr_ready,
    output logic        [NS-1:0] o_wr_ack_valid,
    output hly_wr_ack_t [NS-1:0] o_wr_ack,

    // Uncached streams
    input  logic         [UNC_STREAMS-1:0] i_unc_valid,
    input  hly_unc_req_t [UNC_STREAMS-1:0] i_unc,
    output logic         [UNC_STREAMS-1:0] o_unc_ready,
    output logic         [UNC_STREAMS-1:0] o_unc_rsp_valid,
    output hly_unc_rsp_t [UNC_STREAMS-1:0] o_unc_rsp,

    // Bandwidth regulation
    output hly_bw_vec_t o_bw_vec,
    output hly_bw_evt_t o_bw_evt,

    // AXI4 manager
    output logic                      o_awvalid,
    input  logic                      i_awready,
    output logic       [MEM_ID_W-1:0] o_awid,
    output pa_t                       o_awaddr,
    output axi_len_t                  o_awlen,
    output axi_size_t                 o_awsize,
    output axi_burst_t                o_awburst,
    output logic                      o_wvalid,
    input  logic                      i_wready,
    output line_t                     o_wdata,
    output mask_t                     o_wstrb,
    output logic                      o_wlast,
    input  logic                      i_bvalid,
    output logic                      o_bready,
    input  logic       [MEM_ID_W-1:0] i_bid,
    input  axi_resp_t                 i_bresp,
    output logic                      o_arvalid,
    input  logic                      i_arready,
    output logic       [MEM_ID_W-1:0] o_arid,
    output pa_t                       o_araddr,
    output axi_len_t                  o_arlen,
    output axi_size_t                 o_arsize,
    output axi_burst_t                o_arburst,
    input  logic                      i_rvalid,
    output logic                      o_rready,
    input  logic       [MEM_ID_W-1:0] i_rid,
    input  line_t                     i_rdata,
    input  axi_resp_t                 i_rresp,
    input  logic                      i_rlast,

    output logic     o_err_valid,
    output hly_err_t o_err
);

  // ==========================================================================
  // Stream order
  // ==========================================================================

  // One direction in flight
  logic [UNC_STREAMS-1:0] unc_rd_valid;
  logic [UNC_STREAMS-1:0] unc_wr_valid;
  logic [UNC_STREAMS-1:0] unc_rd_take;
  logic [UNC_STREAMS-1:0] unc_wr_take;
  logic [UNC_STREAMS-1:0] unc_rd_busy;
  logic [UNC_STREAMS-1:0] unc_wr_busy;
  logic [UNC_STREAMS-1:0] unc_rd_rsp_valid;
  logic [UNC_STREAMS-1:0] unc_wr_rsp_valid;
  hly_unc_rsp_t [UNC_STREAMS-1:0] unc_rd_rsp;
  hly_unc_rsp_t [UNC_STREAMS-1:0] unc_wr_rsp;

  always_comb begin
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      unc_rd_valid[stream] = i_unc_valid[stream] && !i_unc[stream].write && !unc_wr_busy[stream];
      unc_wr_valid[stream] = i_unc_valid[stream] && i_unc[stream].write && !unc_rd_busy[stream];
      o_unc_rsp_valid[stream] = unc_rd_rsp_valid[stream] || unc_wr_rsp_valid[stream];
      o_unc_rsp[stream] = unc_wr_rsp_valid[stream] ? unc_wr_rsp[stream] : unc_rd_rsp[stream];
    end
  end

  assign o_unc_ready = unc_rd_take | unc_wr_take;

  // ==========================================================================
  // Bandwidth regulation
  // ==========================================================================

  hly_bw_vec_t bw_vec;
  part_vec_t   rd_charge;
  part_vec_t   aw_charge;
  part_vec_t   w_charge;

  hly_mem_bw u_bw (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bw            (i_cfg.bw),
      .i_commit_pending(i_commit_pending),
      .i_rd_charge     (rd_charge),
      .i_aw_charge     (aw_charge),
      .i_w_charge      (w_charge),
      .o_vec           (bw_vec),
      .o_evt           (o_bw_evt)
  );

  assign o_bw_vec = bw_vec;

  // ==========================================================================
  // Read and write halves
  // ==========================================================================

  logic     rd_err_valid;
  hly_err_t rd_err;
  logic     wr_err_valid;
  logic     wr_err_ready;
  hly_err_t wr_err;

  hly_mem_rd #(
      .PORT_ID  (PORT_ID),
      .NS       (NS),
      .UNC_DEPTH(UNC_DEPTH)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_rd_valid     (i_rd_valid),
      .i_rd           (i_rd),
      .o_rd_ready     (o_rd_ready),
      .o_fill_valid   (o_fill_valid),
      .o_fill         (o_fill),
      .i_unc_valid    (unc_rd_valid),
      .i_unc          (i_unc),
      .o_unc_take     (unc_rd_take),
      .o_unc_busy     (unc_rd_busy),
      .o_unc_rsp_valid(unc_rd_rsp_valid),
      .o_unc_rsp      (unc_rd_rsp),
      .i_rd_low       (bw_vec.rd_low),
      .o_rd_charge    (rd_charge),
      .o_arvalid      (o_arvalid),
      .i_arready      (i_arready),
      .o_arid         (o_arid),
      .o_araddr       (o_araddr),
      .o_arlen        (o_arlen),
      .o_arsize       (o_arsize),
      .o_arburst      (o_arburst),
      .i_rvalid       (i_rvalid),
      .o_rready       (o_rready),
      .i_rid          (i_rid),
      .i_rdata        (i_rdata),
      .i_rresp        (i_rresp),
      .i_rlast        (i_rlast),
      .o_err_valid    (rd_err_valid),
      .o_err          (rd_err)
  );

  hly_mem_wr #(
      .PORT_ID  (PORT_ID),
      .NS       (NS),
      .SLOTS    (SLOTS),
      .UNC_DEPTH(UNC_DEPTH)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_wr_valid     (i_wr_valid),
      .i_wr           (i_wr),
      .o_wr_ready     (o_wr_ready),
      .o_wr_ack_valid (o_wr_ack_valid),
      .o_wr_ack       (o_wr_ack),
      .i_unc_valid    (unc_wr_valid),
      .i_unc          (i_unc),
      .o_unc_take     (unc_wr_take),
      .o_unc_busy     (unc_wr_busy),
      .o_unc_rsp_valid(unc_wr_rsp_valid),
      .o_unc_rsp      (unc_wr_rsp),
      .i_wr_low       (bw_vec.wr_low),
      .o_aw_charge    (aw_charge),
      .o_w_charge     (w_charge),
      .o_awvalid      (o_awvalid),
      .i_awready      (i_awready),
      .o_awid         (o_awid),
      .o_awaddr       (o_awaddr),
      .o_awlen        (o_awlen),
      .o_awsize       (o_awsize),
      .o_awburst      (o_awburst),
      .o_wvalid       (o_wvalid),
      .i_wready       (i_wready),
      .o_wdata        (o_wdata),
      .o_wstrb        (o_wstrb),
      .o_wlast        (o_wlast),
      .i_bvalid       (i_bvalid),
      .o_bready       (o_bready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .o_err_valid    (wr_err_valid),
      .i_err_ready    (wr_err_ready),
      .o_err          (wr_err)
  );

  // ==========================================================================
  // Error merge
  // ==========================================================================

  // Read errors go first
  logic     err_valid_r;
  hly_err_t err_r;

  assign wr_err_ready = !rd_err_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= rd_err_valid || wr_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_err_valid) begin
      err_r <= rd_err;
    end else if (wr_err_valid) begin
      err_r <= wr_err;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (PORT_ID < MEM_PORTS && NS >= 1 && (NS & (NS - 1)) == 0)
    else $fatal(1, "hly_mem_port: PORT_ID below %0d and NS a power of two", MEM_PORTS);
  end

  for (genvar stream = 0; stream < UNC_STREAMS; stream++) begin : g_stream_check
    a_unc_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_unc_valid[stream] && !o_unc_ready[stream] ##1 $past(i_rst_n) |->
        i_unc_valid[stream] && $stable(i_unc[stream]));

    a_unc_one_rsp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(unc_rd_rsp_valid[stream] && unc_wr_rsp_valid[stream]));

    // One direction per stream
    a_unc_one_direction :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(unc_rd_busy[stream] && unc_wr_busy[stream]));

    a_unc_one_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(unc_rd_take[stream] && unc_wr_take[stream]));
  end
`endif

endmodule
