// ============================================================================
// hly_stash_issue.sv : stash ring decision and staging read-out
// ============================================================================

module hly_stash_issue
  import hly_pkg::*;
  import hly_stash_rec_pkg::*;
#(
    parameter int unsigned PORT        = 0,
    parameter int unsigned BURST_DEPTH = 8,
    parameter int unsigned DEC_DEPTH   = 4,
    parameter int unsigned WORK_DEPTH  = 8,
    parameter int unsigned LINE_DEPTH  = 8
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

    // Ring decision
    output logic           o_space_valid,
    output hly_space_req_t o_space,
    input  logic           i_space_ready,
    input  hly_space_gnt_t i_space_gnt,

    // Slot allocation
    input  logic            i_alloc_ready,
    input  slot_t           i_alloc_slot,
    output logic            o_alloc_valid,
    output hly_rec_fields_t o_alloc_rec,
    output hly_retire_t     o_alloc_ret,

    // Class count
    output logic                         o_count_valid,
    output logic       [PORT_CHAN_W-1:0] o_count_channel,
    output hly_class_e                   o_count_class,

    // Staging reads and release
    output logic         o_rd_valid,
    output stage_idx_t   o_rd_line,
    input  logic         i_rd_ready,
    input  logic         i_rd_valid,
    input  line_t        i_rd_data,
    output burst_lines_t o_release,

    // Ring data lines
    output logic     o_line_valid,
    output hly_req_t o_line,
    input  logic     i_line_ready
);

  // Records carry channel 8p + c
  localparam logic [CHAN_W-PORT_CHAN_W-1:0] PORT_ID = (CHAN_W - PORT_CHAN_W)'(PORT);

  typedef struct packed {
    hly_burst_t     burst;
    hly_track_res_t res;
  } joined_t;

  typedef struct packed {
    hly_line_side_t side;
    line_t          data;
  } line_entry_t;

  // ==========================================================================
  // Tracker fork and join
  // ==========================================================================

  // The burst waits in order beside its tracker request. Both sides must take
  // it in one cycle, and the queue's push ready only falls on a push, so the
  // tracker's valid never drops before its handshake.
  logic       burst_push_ready;
  logic       burst_head_valid;
  hly_burst_t burst_head;
  logic       pair_ready;
  logic       pair;

  assign o_track_valid       = i_burst_valid && burst_push_ready;
  assign o_track_req.channel = i_burst.hdr.channel;
  assign o_track_req.seq     = i_burst.hdr.seq;
  assign o_track_req.fault   = i_burst.fault;
  assign o_burst_ready       = burst_push_ready && i_track_ready;

  hly_fifo #(
      .T     (hly_burst_t),
      .DEPTH (BURST_DEPTH),
      .BYPASS(1'b0)
  ) u_burst_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_burst_valid && i_track_ready),
      .i_push_data (i_burst),
      .o_push_ready(burst_push_ready),
      .o_pop_valid (burst_head_valid),
      .o_pop_data  (burst_head),
      .i_pop_ready (pair),
      .o_count     ()
  );

  assign o_track_ready = burst_head_valid && pair_ready;
  assign pair          = burst_head_valid && i_track_valid && pair_ready;

  // ==========================================================================
  // Ring decision
  // ==========================================================================

  logic            dec_valid;
  joined_t         dec;
  logic            work_push_ready;
  logic            store;
  logic            decide;
  logic            stored;
  hly_drop_e       drop;
  hly_stage_work_t work;

  hly_fifo #(
      .T     (joined_t),
      .DEPTH (DEC_DEPTH),
      .BYPASS(1'b0)
  ) u_dec_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(pair),
      .i_push_data ('{burst: burst_head, res: i_track_res}),
      .o_push_ready(pair_ready),
      .o_pop_valid (dec_valid),
      .o_pop_data  (dec),
      .i_pop_ready (decide),
      .o_count     ()
  );

  // Ring space for stored bursts
  assign store           = (dec.res.cls == CLASS_GOOD) || (dec.res.cls == CLASS_GAP);

  assign o_space_valid   = dec_valid && i_alloc_ready && work_push_ready;
  assign o_space.store   = store;
  assign o_space.channel = dec.burst.hdr.channel;
  assign o_space.lines   = dec.burst.lines;
  assign decide          = o_space_valid && i_space_ready;

  assign stored          = store && (i_space_gnt.drop == DROP_NONE);
  assign drop            = store ? i_space_gnt.drop : dec.res.drop;

  // Record fields
  always_comb begin
    o_alloc_rec.body.seq = dec.burst.hdr.seq;
    o_alloc_rec.body.channel = {PORT_ID, dec.burst.hdr.channel};
    o_alloc_rec.body.cls = dec.res.cls;
    o_alloc_rec.body.drop = drop;
    o_alloc_rec.body.ring = (store && (i_space_gnt.drop != DROP_NO_RING)) ? i_space_gnt.ring : '0;
    o_alloc_rec.body.timestamp = dec.burst.hdr.timestamp;
    o_alloc_rec.body.length = dec.burst.hdr.length;
    o_alloc_rec.body.beats = dec.burst.beats;
    o_alloc_rec.body.lost = dec.res.lost;
    o_alloc_rec.body.off = stored ? i_space_gnt.off : '0;
    o_alloc_rec.body.crc = dec.burst.hdr.crc;
    o_alloc_rec.body.crc_calc = dec.burst.crc_calc;
    o_alloc_rec.body.seg = stored ? i_space_gnt.seg : '0;
    o_alloc_rec.body.trig_burst = stored && i_space_gnt.trig_burst;
    o_alloc_rec.body.end_burst = stored && i_space_gnt.end_burst;
    o_alloc_rec.rec_la = i_space_gnt.rec_la;
    o_alloc_rec.rec_part = i_space_gnt.rec_part;
  end

  // Retirement fields
  always_comb begin
    o_alloc_ret.stored = stored;
    o_alloc_ret.ring   = i_space_gnt.ring;
    o_alloc_ret.epoch  = i_space_gnt.epoch;
    o_alloc_ret.win    = i_space_gnt.win;
    o_alloc_ret.lines  = dec.burst.lines;
    o_alloc_ret.seg    = i_space_gnt.seg;
    o_alloc_ret.end_burst = i_space_gnt.end_burst;
  end

  assign o_alloc_valid   = decide;
  assign o_count_valid   = decide;
  assign o_count_channel = dec.burst.hdr.channel;
  assign o_count_class   = dec.res.cls;

  // Staging work
  always_comb begin
    work.slot     = i_alloc_slot;
    work.stored   = stored;
    work.first    = dec.burst.first;
    work.lines    = dec.burst.lines;
    work.ring_la  = i_space_gnt.ring_la;
    work.off      = i_space_gnt.off;
    work.seg_base = i_space_gnt.seg_base;
    work.seg_end  = i_space_gnt.seg_base + i_space_gnt.entries;
    work.part     = i_space_gnt.part;
    work.iso      = i_space_gnt.iso;
    work.nt       = i_space_gnt.nt;
  end

  // ==========================================================================
  // Staging read-out
  // ==========================================================================

  logic            work_valid;
  hly_stage_work_t work_head;
  logic            work_pop;
  burst_lines_t    line_idx_r;
  ring_off_t       ring_idx_r;
  ring_off_t       ring_idx;
  ring_off_t       ring_idx_nxt;
  logic            last_line;
  logic            line_credit;
  logic            read;
  logic            skip;
  burst_lines_t    release_nxt;
  burst_lines_t    release_r;
  hly_line_side_t  side;

  hly_fifo_reg #(
      .T    (hly_stage_work_t),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(decide),
      .i_push_data (work),
      .o_push_ready(work_push_ready),
      .o_pop_valid (work_valid),
      .o_pop_data  (work_head),
      .i_pop_ready (work_pop),
      .o_next_valid(),
      .o_next_data (),
      .o_count     ()
  );

  // A dropped burst frees its lines in one cycle, once every earlier line is freed
  assign skip = work_valid && !(work_head.stored && (work_head.lines != '0));
  assign o_rd_valid = work_valid && work_head.stored && (work_head.lines != '0) && line_credit;
  assign o_rd_line = work_head.first + stage_idx_t'(line_idx_r);
  assign read = o_rd_valid && i_rd_ready;
  assign last_line = (line_idx_r + burst_lines_t'(1)) == work_head.lines;
  assign work_pop = skip || (read && last_line);

  // Ring position, wrapping inside the segment
  assign ring_idx = (line_idx_r == '0) ? work_head.off : ring_idx_r;
  assign ring_idx_nxt = (ring_idx + ring_off_t'(1) == work_head.seg_end) ? work_head.seg_base :
      ring_idx + ring_off_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_idx_r <= '0;
    end else if (read) begin
      line_idx_r <= last_line ? '0 : line_idx_r + burst_lines_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      ring_idx_r <= ring_idx_nxt;
    end
  end

  always_comb begin
    release_nxt = '0;
    if (skip) begin
      release_nxt = work_head.lines;
    end else if (read) begin
      release_nxt = burst_lines_t'(1);
    end
  end

  // Released a cycle after the read, so the receiver never rewrites a line
  // before the staging buffer has read it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= '0;
    end else begin
      release_r <= release_nxt;
    end
  end

  assign o_release = release_r;

  always_comb begin
    side.slot = work_head.slot;
    side.la   = work_head.ring_la + la_t'(ring_idx);
    side.part = work_head.part;
    side.iso  = work_head.iso;
    side.nt   = work_head.nt;
  end

  // ==========================================================================
  // Data line queue
  // ==========================================================================

  // One credit per queue entry covers the reads in flight, so the staging
  // data, which has no ready, always finds room
  logic           side_valid;
  hly_line_side_t side_head;
  line_entry_t    line_head;

  hly_credit #(
      .MAX(LINE_DEPTH)
  ) u_line_credit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (read),
      .i_give (o_line_valid && i_line_ready),
      .o_avail(line_credit),
      .o_count()
  );

  hly_fifo #(
      .T     (hly_line_side_t),
      .DEPTH (LINE_DEPTH),
      .BYPASS(1'b0)
  ) u_side_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(read),
      .i_push_data (side),
      .o_push_ready(),
      .o_pop_valid (side_valid),
      .o_pop_data  (side_head),
      .i_pop_ready (i_rd_valid),
      .o_count     ()
  );

  // Held in a register file, so an entry shows at the head a cycle later
  // than in a flop queue
  hly_fifo_rf #(
      .T    (line_entry_t),
      .DEPTH(LINE_DEPTH)
  ) u_line_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_rd_valid),
      .i_push_data ('{side: side_head, data: i_rd_data}),
      .o_push_ready(),
      .o_pop_valid (o_line_valid),
      .o_pop_data  (line_head),
      .i_pop_ready (i_line_ready),
      .o_count     ()
  );

  always_comb begin
    o_line      = '0;
    o_line.src  = src_t'(SRC_STASH + PORT);
    o_line.tag  = tag_t'(line_head.side.slot);
    o_line.op   = OP_WRITE;
    o_line.la   = line_head.side.la;
    o_line.mask = '1;
    o_line.data = line_head.data;
    o_line.part = line_head.side.part;
    o_line.nt   = line_head.side.nt;
    o_line.iso  = line_head.side.iso;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_burst_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_burst_valid && !o_burst_ready ##1 $past(i_rst_n) |-> i_burst_valid && $stable(
      i_burst
  ));

  a_track_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_track_valid && !i_track_ready ##1 $past(i_rst_n) |-> o_track_valid);

  a_track_result_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_track_valid |-> burst_head_valid);

  a_space_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_space_valid && !i_space_ready ##1 $past(i_rst_n) |-> o_space_valid && $stable(
      o_space
  ));

  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> i_alloc_ready);

  a_stored_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && stored |-> dec.burst.lines != '0 && int'(dec.burst.lines) <= BURST_LINES);

  a_grant_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && stored |-> i_space_gnt.entries != '0 &&
      ring_off_t'(i_space_gnt.off - i_space_gnt.seg_base) < i_space_gnt.entries);

  a_capture_only_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide && !stored |-> i_space_gnt.seg == '0 && !i_space_gnt.trig_burst &&
      !i_space_gnt.end_burst);

  a_record_capture_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !o_alloc_ret.stored |-> o_alloc_rec.body.seg == '0 &&
      !o_alloc_rec.body.trig_burst && !o_alloc_rec.body.end_burst);

  a_line_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read |-> ring_off_t'(ring_idx - work_head.seg_base) <
      ring_off_t'(work_head.seg_end - work_head.seg_base));

  a_line_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read |-> side.la == work_head.ring_la + la_t'(work_head.seg_base) +
      (la_t'(ring_off_t'(work_head.off - work_head.seg_base)) + la_t'(line_idx_r)) %
      la_t'(ring_off_t'(work_head.seg_end - work_head.seg_base)));

  a_release_at_most_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_release) <= BURST_LINES);

  a_stage_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> side_valid);

  a_line_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> u_line_fifo.o_push_ready);

  a_line_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_valid && !i_line_ready ##1 $past(i_rst_n) |-> o_line_valid && $stable(
      o_line
  ));
`endif

endmodule
