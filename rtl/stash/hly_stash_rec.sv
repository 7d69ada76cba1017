// ============================================================================
// hly_stash_rec.sv : stash back end, ring lines, records and retirement
// ============================================================================

module hly_stash_rec
  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_stash_rec_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Closed bursts from the receiver
    input  logic       i_burst_valid,
    input  hly_burst_t i_burst,
    output logic       o_burst_ready,

    // Sequence tracker
    output logic           o_track_valid,
    output hly_track_req_t o_track_req,
    input  logic           i_track_ready,
    input  logic           i_track_valid,
    input  hly_track_res_t i_track_res,
    output logic           o_track_ready,

    // Class counters
    input  logic                                               i_snapshot,
    output logic [PORT_CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] o_ch_class,

    // Ring decision
    output logic           o_space_valid,
    output hly_space_req_t o_space,
    input  logic           i_space_ready,
    input  hly_space_gnt_t i_space_gnt,

    // Staging reads and release
    output logic         o_rd_valid,
    output stage_idx_t   o_rd_line,
    input  logic         i_rd_ready,
    input  logic         i_rd_valid,
    input  line_t        i_rd_data,
    output burst_lines_t o_release,

    // Crossbar port
    output logic     o_req_valid,
    output hly_req_t o_req,
    input  logic     i_req_ready,
    input  logic     i_rsp_valid,
    input  hly_ack_t i_rsp,

    // Burst retirement
    output logic        o_retire_valid,
    output hly_retire_t o_retire
);

  logic                              alloc_ready;
  slot_t                             alloc_slot;
  logic                              alloc_valid;
  hly_rec_fields_t                   alloc_rec;
  hly_retire_t                       alloc_ret;
  logic                              count_valid;
  logic            [PORT_CHAN_W-1:0] count_channel;
  hly_class_e                        count_class;
  logic                              line_valid;
  hly_req_t                          line;
  logic                              line_ready;
  logic                              rec_valid;
  hly_req_t                          rec;
  logic                              rec_ready;

  // ==========================================================================
  // Decision and staging read-out
  // ==========================================================================

  hly_stash_issue #(
      .PORT(PORT)
  ) u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_burst_valid  (i_burst_valid),
      .i_burst        (i_burst),
      .o_burst_ready  (o_burst_ready),
      .o_track_valid  (o_track_valid),
      .o_track_req    (o_track_req),
      .i_track_ready  (i_track_ready),
      .i_track_valid  (i_track_valid),
      .i_track_res    (i_track_res),
      .o_track_ready  (o_track_ready),
      .o_space_valid  (o_space_valid),
      .o_space        (o_space),
      .i_space_ready  (i_space_ready),
      .i_space_gnt    (i_space_gnt),
      .i_alloc_ready  (alloc_ready),
      .i_alloc_slot   (alloc_slot),
      .o_alloc_valid  (alloc_valid),
      .o_alloc_rec    (alloc_rec),
      .o_alloc_ret    (alloc_ret),
      .o_count_valid  (count_valid),
      .o_count_channel(count_channel),
      .o_count_class  (count_class),
      .o_rd_valid     (o_rd_valid),
      .o_rd_line      (o_rd_line),
      .i_rd_ready     (i_rd_ready),
      .i_rd_valid     (i_rd_valid),
      .i_rd_data      (i_rd_data),
      .o_release      (o_release),
      .o_line_valid   (line_valid),
      .o_line         (line),
      .i_line_ready   (line_ready)
  );

  hly_stash_count u_count (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (count_valid),
      .i_channel (count_channel),
      .i_class   (count_class),
      .i_snapshot(i_snapshot),
      .o_ch_class(o_ch_class)
  );

  // ==========================================================================
  // Slots, records and retirement
  // ==========================================================================

  hly_stash_retire #(
      .PORT(PORT)
  ) u_retire (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_alloc_ready (alloc_ready),
      .o_alloc_slot  (alloc_slot),
      .i_alloc_valid (alloc_valid),
      .i_alloc_rec   (alloc_rec),
      .i_alloc_ret   (alloc_ret),
      .i_rsp_valid   (i_rsp_valid),
      .i_rsp         (i_rsp),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .i_rec_ready   (rec_ready),
      .o_retire_valid(o_retire_valid),
      .o_retire      (o_retire)
  );

  // ==========================================================================
  // Request port
  // ==========================================================================

  // Records go first, so that retirement and ring space keep moving
  logic     out_valid_r;
  hly_req_t out_r;
  logic     out_load;

  assign out_load   = !out_valid_r || i_req_ready;
  assign rec_ready  = out_load;
  assign line_ready = out_load && !rec_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= rec_valid || line_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      out_r <= rec_valid ? rec : line;
    end
  end

  assign o_req_valid = out_valid_r;
  assign o_req       = out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready ##1 $past(i_rst_n) |-> o_req_valid && $stable(
      o_req
  ));

  a_req_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> o_req.src == src_t'(SRC_STASH + PORT) && o_req.op == OP_WRITE && o_req.mask == '1 &&
      int'(o_req.tag) < STASH_SLOTS);

  a_ack_is_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid |-> i_rsp.src == src_t'(SRC_STASH + PORT) && !i_rsp.err);

  a_retire_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_retire_valid |-> int'(o_retire.lines) <= BURST_LINES);
`endif

endmodule
