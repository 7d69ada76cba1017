// ============================================================================
// hly_stash.sv : stash ingress, receiver to ring lines and records
// ============================================================================

module hly_stash
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Stream subordinate
    input  logic                    i_tvalid,
    output logic                    o_tready,
    input  logic [STASH_DATA_W-1:0] i_tdata,
    input  logic [STASH_KEEP_W-1:0] i_tkeep,
    input  logic                    i_tlast,
    input  logic [STASH_USER_W-1:0] i_tuser,

    // Settings and counters
    input  logic                                                        i_enable,
    input  hly_chan_cfg_t [PORT_CHANNELS-1:0]                           i_chan,
    output logic          [PORT_CHANNELS-1:0][  SEQ_W-1:0]              o_ch_expect,
    input  logic                                                        i_snapshot,
    output logic          [PORT_CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] o_ch_class,

    // Ring decision
    output logic           o_space_valid,
    output hly_space_req_t o_space,
    input  logic           i_space_ready,
    input  hly_space_gnt_t i_space_gnt,

    // Retirement, no ready
    output logic        o_retire_valid,
    output hly_retire_t o_retire,

    // Crossbar port
    output logic     o_req_valid,
    output hly_req_t o_req,
    input  logic     i_req_ready,
    input  logic     i_rsp_valid,
    input  hly_ack_t i_rsp,

    // Error report
    output logic     o_err_valid,
    output hly_err_t o_err
);

  localparam int unsigned ERR_SRC = (PORT == 0) ? ERR_SRC_STASH : ERR_SRC_STASH1;

  logic           [PORT_CHANNELS-1:0] chan_en;

  logic                               wr_valid;
  stage_idx_t                         wr_line;
  logic           [ STASH_DATA_W-1:0] wr_data;
  burst_lines_t                       release_lines;
  logic                               burst_valid;
  hly_burst_t                         burst;
  logic                               burst_ready;

  logic                               rd_valid;
  stage_idx_t                         rd_line;
  logic                               rd_ready;
  logic                               rd_data_valid;
  logic           [ STASH_DATA_W-1:0] rd_data;

  logic                               track_valid;
  hly_track_req_t                     track_req;
  logic                               track_ready;
  logic                               res_valid;
  hly_track_res_t                     res;
  logic                               res_ready;

  always_comb begin
    for (int unsigned chan = 0; chan < PORT_CHANNELS; chan++) begin
      chan_en[chan] = i_chan[chan].en;
    end
  end

  // ==========================================================================
  // Receiver and staging buffer
  // ==========================================================================

  hly_stash_rx #(
      .PORT(PORT)
  ) u_rx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tvalid     (i_tvalid),
      .o_tready     (o_tready),
      .i_tdata      (i_tdata),
      .i_tkeep      (i_tkeep),
      .i_tlast      (i_tlast),
      .i_tuser      (i_tuser),
      .i_enable     (i_enable),
      .i_chan_en    (chan_en),
      .o_wr_valid   (wr_valid),
      .o_wr_line    (wr_line),
      .o_wr_data    (wr_data),
      .i_release    (release_lines),
      .o_burst_valid(burst_valid),
      .o_burst      (burst),
      .i_burst_ready(burst_ready),
      .o_err_valid  (o_err_valid),
      .o_err        (o_err)
  );

  hly_stash_stage u_stage (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_line (wr_line),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_line (rd_line),
      .o_rd_ready(rd_ready),
      .o_rd_valid(rd_data_valid),
      .o_rd_data (rd_data)
  );

  // ==========================================================================
  // Sequence tracker
  // ==========================================================================

  hly_stash_track #(
      .CHANNEL_COUNT(PORT_CHANNELS)
  ) u_track (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_chan  (i_chan),
      .i_valid (track_valid),
      .i_req   (track_req),
      .o_ready (track_ready),
      .o_valid (res_valid),
      .o_res   (res),
      .i_ready (res_ready),
      .o_expect(o_ch_expect)
  );

  // ==========================================================================
  // Records and retirement
  // ==========================================================================

  hly_stash_rec #(
      .PORT(PORT)
  ) u_rec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_burst_valid (burst_valid),
      .i_burst       (burst),
      .o_burst_ready (burst_ready),
      .o_track_valid (track_valid),
      .o_track_req   (track_req),
      .i_track_ready (track_ready),
      .i_track_valid (res_valid),
      .i_track_res   (res),
      .o_track_ready (res_ready),
      .i_snapshot    (i_snapshot),
      .o_ch_class    (o_ch_class),
      .o_space_valid (o_space_valid),
      .o_space       (o_space),
      .i_space_ready (i_space_ready),
      .i_space_gnt   (i_space_gnt),
      .o_rd_valid    (rd_valid),
      .o_rd_line     (rd_line),
      .i_rd_ready    (rd_ready),
      .i_rd_valid    (rd_data_valid),
      .i_rd_data     (rd_data),
      .o_release     (release_lines),
      .o_req_valid   (o_req_valid),
      .o_req         (o_req),
      .i_req_ready   (i_req_ready),
      .i_rsp_valid   (i_rsp_valid),
      .i_rsp         (i_rsp),
      .o_retire_valid(o_retire_valid),
      .o_retire      (o_retire)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Staging lines held
  int unsigned held;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held <= 0;
    end else begin
      held <= held + 32'(wr_valid) - 32'(release_lines);
    end
  end

  a_release_within_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(release_lines) <= int'(held));

  a_staging_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held <= STAGE_LINES);

  a_err_is_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> o_err.src == ERR_SRC_W'(ERR_SRC));
`endif

endmodule
