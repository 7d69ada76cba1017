// ============================================================================
// hly_host_rd.sv : read split into line requests and pieces
// ============================================================================

module hly_host_rd
  import hly_pkg::*;
  import hly_host_pkg::*;
#(
    parameter int unsigned HOST_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Accepted reads
    input  logic          i_txn_valid,
    input  hly_host_txn_t i_txn,
    output logic          o_txn_ready,

    // Reorder buffer entry
    input logic     i_rtxn_ok,
    input txn_idx_t i_rtxn_idx,

    // Line requests
    output logic     o_req_valid,
    output hly_req_t o_req,
    input  logic     i_req_ready,

    // Uncached read pieces
    output logic         o_unc_valid,
    output hly_unc_req_t o_unc,
    input  logic         i_unc_ready,
    output logic         o_unc_done,
    input  unc_seq_t     i_unc_wr_count,
    input  unc_seq_t     i_unc_wr_sent,

    // Reorder slots
    input  logic     i_slot_ok,
    input  slot_t    i_slot,
    output logic     o_alloc_valid,
    output txn_idx_t o_alloc_txn,
    output logic     o_alloc_uncached,
    output logic     o_alloc_first,
    output logic     o_alloc_last
);

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  localparam int unsigned SPLIT_DEPTH = 2;
  localparam int unsigned SPLIT_CNT_W = $clog2(SPLIT_DEPTH + 1);

  logic                            split_push_ready;
  logic                            split_valid;
  hly_host_txn_t                   split_head;
  hly_host_txn_t                   split_in;
  logic                            split_pop;
  logic                            accept;
  logic          [SPLIT_CNT_W-1:0] split_count;
  logic                            unused_count;

  assign unused_count = ^split_count;
  assign o_txn_ready  = i_rtxn_ok && split_push_ready;
  assign accept       = i_txn_valid && o_txn_ready;

  always_comb begin
    split_in          = i_txn;
    split_in.unc_mark = i_unc_wr_count;
    split_in.rtxn     = i_rtxn_idx;
  end

  // Refused reads bypass the split
  hly_fifo #(
      .T     (hly_host_txn_t),
      .DEPTH (SPLIT_DEPTH),
      .BYPASS(1'b1)
  ) u_split_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(accept && (i_txn.err == RESP_OKAY)),
      .i_push_data (split_in),
      .o_push_ready(split_push_ready),
      .o_pop_valid (split_valid),
      .o_pop_data  (split_head),
      .i_pop_ready (split_pop),
      .o_count     (split_count)
  );


  // ==========================================================================
  // Line visits
  // ==========================================================================

  logic                              cur_vld_r;
  logic                              cur_vld_nxt;
  hly_host_txn_t                     cur_r;
  logic          [      VISIT_W-1:0] visit_r;
  logic          [      VISIT_W-1:0] visit_nxt;

  hly_host_txn_t                     src;
  logic                              src_vld;
  logic          [      VISIT_W-1:0] visit;
  logic                              first;
  logic                              last;
  line_idx_t                         line;
  logic                              full;
  logic          [PIECE_BEATS_W-1:0] beats;
  page_off_t                         offset;
  logic                              fire;

  logic                              slot_ok;

  logic                              unused_src;
  assign unused_src = ^{src.id, src.len, src.hit, src.win};

  assign src        = cur_vld_r ? cur_r : split_head;
  assign src_vld    = cur_vld_r || split_valid;
  assign visit      = cur_vld_r ? visit_r : '0;
  assign first      = (visit == '0);
  assign last       = (visit == src.visits - VISIT_W'(1));
  assign slot_ok    = i_slot_ok;

  always_comb begin
    line_idx_t start;
    start = src.addr[PAGE_OFF_W-1:LINE_OFF_W];
    line  = (start & ~src.line_mask) | ((start + line_idx_t'(visit)) & src.line_mask);
    full  = first ? src.first_full : (last ? src.last_full : src.mid_full);
    beats = first ? src.first_beats : (last ? src.last_beats : src.mid_beats);
    if (src.burst == BURST_FIXED) begin
      offset = src.addr[PAGE_OFF_W-1:0];
    end else if (first) begin
      offset = src.first_off;
    end else begin
      offset = {line, 6'd0};
    end
  end

  // Route to stream or crossbar
  assign o_req_valid = src_vld && slot_ok && !src.uncached;

  // Wait for earlier write pieces
  assign o_unc_valid = src_vld && slot_ok && src.uncached && (i_unc_wr_sent == src.unc_mark);
  assign o_unc_done  = o_unc_valid && i_unc_ready && last;
  assign fire        = (o_req_valid && i_req_ready) || (o_unc_valid && i_unc_ready);
  assign split_pop   = fire && !cur_vld_r;

  always_comb begin
    o_req      = '0;
    o_req.src  = src_t'(HOST_ID);
    o_req.tag  = tag_t'(i_slot);
    o_req.la   = {src.page, line};
    o_req.mask = '1;
    o_req.part = src.part;
    o_req.nt   = src.nt;
    o_req.iso  = src.iso;
    if (src.bypass) begin
      o_req.op = OP_BYP_READ;
    end else if (src.consume && full) begin
      o_req.op = OP_CONSUME;
    end else begin
      o_req.op = OP_READ;
    end

    o_unc       = '0;
    o_unc.write = 1'b0;
    o_unc.addr  = {src.page, offset};
    o_unc.size  = src.size;
    o_unc.len   = UNC_LEN_W'(beats - PIECE_BEATS_W'(1));
    o_unc.tag   = tag_t'(i_slot);
    o_unc.part  = src.part;
    o_unc.iso   = src.iso;
  end

  always_comb begin
    cur_vld_nxt = cur_vld_r;
    visit_nxt   = visit_r;
    if (fire) begin
      cur_vld_nxt = !last;
      visit_nxt   = visit + VISIT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_vld_r <= 1'b0;
    end else begin
      cur_vld_r <= cur_vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    visit_r <= visit_nxt;
    if (split_pop) begin
      cur_r <= split_head;
    end
  end

  // ==========================================================================
  // Reorder slots
  // ==========================================================================

  assign o_alloc_valid    = fire;
  assign o_alloc_txn      = src.rtxn;
  assign o_alloc_uncached = src.uncached;
  assign o_alloc_first    = first;
  assign o_alloc_last     = last;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready ##1 $past(i_rst_n) |-> o_req_valid && $stable(o_req));

  a_unc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unc_valid && !i_unc_ready ##1 $past(i_rst_n) |-> o_unc_valid && $stable(o_unc));

  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_req_valid && o_unc_valid));

  a_split_only_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_vld |-> src.err == RESP_OKAY);
`endif

endmodule
