// ============================================================================
// hly_host_wr.sv : write gather, line writes and B ordering
// ============================================================================

module hly_host_wr
  import hly_pkg::*;
  import hly_host_pkg::*;
#(
    parameter int unsigned HOST_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Accepted writes
    input  logic          i_txn_valid,
    input  hly_host_txn_t i_txn,
    output logic          o_txn_ready,

    // W beats from the input register
    input  logic                   i_wvalid,
    output logic                   o_wready,
    output logic                   o_w_loaded,
    input  logic [HOST_DATA_W-1:0] i_wdata,
    input  logic [HOST_STRB_W-1:0] i_wstrb,
    input  logic                   i_wlast,

    // AXI B
    output logic      o_bvalid,
    input  logic      i_bready,
    output axi_id_t   o_bid,
    output axi_resp_t o_bresp,

    // Line writes
    output logic     o_req_valid,
    output hly_req_t o_req,
    input  logic     i_req_ready,

    // Uncached write pieces
    output logic         o_unc_valid,
    output hly_unc_req_t o_unc,
    input  logic         i_unc_ready,
    output logic         o_unc_emit,
    input  unc_seq_t     i_unc_rd_count,
    input  unc_seq_t     i_unc_rd_sent,

    // Line and piece responses
    input logic         i_rsp_valid,
    input hly_rsp_t     i_rsp,
    input logic         i_unc_rsp_valid,
    input hly_unc_rsp_t i_unc_rsp,

    // WLAST errors
    output logic     o_err_valid,
    output hly_err_t o_err,
    input  logic     i_err_taken,

    // Finished writes
    output logic     o_done_valid,
    output win_idx_t o_done_win
);

  localparam int unsigned HALF_BYTES = HOST_STRB_W;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [PEND_W-1:0] pend_t;

  // Write piece with read count
  typedef struct packed {
    hly_unc_req_t req;
    unc_seq_t     mark;
  } piece_t;

  logic [      TXN_W:0] order_count;
  logic [OUT_CNT_W-1:0] line_count;
  logic [OUT_CNT_W-1:0] piece_count;
  logic                 unused_inputs;

  assign unused_inputs = ^{i_txn.consume, i_txn.visits, i_txn.line_mask, i_txn.first_full,
                           i_txn.last_full, i_txn.mid_full, i_txn.first_beats, i_txn.mid_beats,
                           i_txn.last_beats, i_txn.unc_mark, i_txn.rtxn, i_rsp.src, i_rsp.data, i_unc_rsp.data,
                           order_count, line_count, piece_count};

  // ==========================================================================
  // Transaction table
  // ==========================================================================

  logic            [     HOST_TXNS-1:0] valid_r;
  logic            [     HOST_TXNS-1:0] valid_nxt;
  axi_id_t         [     HOST_TXNS-1:0] id_r;
  pend_t           [     HOST_TXNS-1:0] pend_r;
  pend_t           [     HOST_TXNS-1:0] pend_nxt;
  logic            [     HOST_TXNS-1:0] data_done_r;
  logic            [     HOST_TXNS-1:0] data_done_nxt;
  axi_resp_t       [     HOST_TXNS-1:0] resp_r;
  axi_resp_t       [     HOST_TXNS-1:0] resp_nxt;
  logic            [     HOST_TXNS-1:0] dep_vld_r;
  logic            [     HOST_TXNS-1:0] dep_vld_nxt;
  txn_idx_t        [     HOST_TXNS-1:0] dep_idx_r;
  logic            [     HOST_TXNS-1:0] hit_r;
  win_idx_t        [     HOST_TXNS-1:0] win_r;

  // Youngest write per ID
  logic            [(1<<HOST_ID_W)-1:0] tail_vld_r;
  logic            [(1<<HOST_ID_W)-1:0] tail_vld_nxt;
  txn_idx_t        [(1<<HOST_ID_W)-1:0] tail_idx_r;

  txn_idx_t                             alloc_idx;
  logic                                 alloc_ok;
  logic                                 order_push_ready;
  logic                                 accept;
  hly_host_wattr_t                      wattr;

  always_comb begin
    alloc_idx = '0;
    for (int idx = HOST_TXNS - 1; idx >= 0; idx--) begin
      if (!valid_r[idx]) begin
        alloc_idx = txn_idx_t'(idx);
      end
    end
  end

  assign alloc_ok    = !(&valid_r);
  assign o_txn_ready = alloc_ok && order_push_ready;
  assign accept      = i_txn_valid && o_txn_ready;

  always_comb begin
    wattr           = '0;
    wattr.addr      = i_txn.addr;
    wattr.len       = i_txn.len;
    wattr.size      = i_txn.size;
    wattr.burst     = i_txn.burst;
    wattr.err       = i_txn.err;
    wattr.uncached  = i_txn.uncached;
    wattr.bypass    = i_txn.bypass;
    wattr.nt        = i_txn.nt;
    wattr.part      = i_txn.part;
    wattr.iso       = i_txn.iso;
    wattr.page      = i_txn.page;
    wattr.first_off = i_txn.first_off;
  end

  // W data is taken in AW order, never before its AW. The attributes wait in a
  // register file, and the next head is read as the current one completes.
  logic            order_valid;
  txn_idx_t        order_idx;
  logic            head_load;
  logic            wt_valid;
  txn_idx_t        wt_idx;
  hly_host_wattr_t wt;
  logic            wt_pop;

  hly_fifo #(
      .T     (txn_idx_t),
      .DEPTH (HOST_TXNS),
      .BYPASS(1'b0)
  ) u_order_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(accept),
      .i_push_data (alloc_idx),
      .o_push_ready(order_push_ready),
      .o_pop_valid (order_valid),
      .o_pop_data  (order_idx),
      .i_pop_ready (head_load),
      .o_count     (order_count)
  );

  hly_rf_1r1w #(
      .WIDTH   ($bits(hly_host_wattr_t)),
      .DEPTH   (HOST_TXNS),
      .READ_LAT(1)
  ) u_attr_rf (
      .i_clk  (i_clk),
      .i_re   (head_load),
      .i_raddr(order_idx),
      .o_rdata(wt),
      .i_we   (accept),
      .i_waddr(alloc_idx),
      .i_wdata(wattr),
      .i_wmask('1)
  );

  assign head_load = order_valid && (!wt_valid || wt_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_valid <= 1'b0;
    end else if (head_load || wt_pop) begin
      wt_valid <= head_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      wt_idx <= order_idx;
    end
  end

  // ==========================================================================
  // W gather
  // ==========================================================================

  logic                          g_act_r;
  page_off_t                     g_addr_r;
  axi_len_t                      g_idx_r;
  logic                          g_discard_r;

  logic                          lb_vld_r;
  line_t                         lb_data_r;
  mask_t                         lb_mask_r;
  page_off_t                     lb_addr_r;
  logic      [PIECE_BEATS_W-1:0] lb_beats_r;

  logic                          line_push_ready;
  logic                          piece_push_ready;
  logic                          werr_vld_r;
  hly_err_t                      werr_r;

  logic                          beat;
  page_off_t                     addr;
  page_off_t                     addr_next;
  axi_len_t                      idx;
  logic                          drop;
  logic                          last_by_len;
  logic                          visit_end;
  logic      [  HOST_STRB_W-1:0] lanes;
  line_t                         merged_data;
  mask_t                         merged_mask;
  page_off_t                     piece_addr;
  logic      [PIECE_BEATS_W-1:0] piece_beats;
  logic                          wrap_in_line;
  logic                          emit;
  logic                          complete;
  logic                          wlast_err;

  assign o_wready = i_enable && wt_valid && line_push_ready && piece_push_ready && !werr_vld_r;
  assign beat = i_wvalid && o_wready;
  assign o_w_loaded = wt_valid;

  assign addr = g_act_r ? g_addr_r : wt.addr[PAGE_OFF_W-1:0];
  assign idx = g_act_r ? g_idx_r : '0;
  assign drop = (wt.err != RESP_OKAY) || g_discard_r;
  assign last_by_len = (idx == wt.len);
  assign addr_next = next_beat_addr(addr, wt.size, wt.burst, wt.len);
  assign visit_end   = (wt.burst == BURST_FIXED) || last_by_len || i_wlast ||
                       (addr_next[PAGE_OFF_W-1:LINE_OFF_W] != addr[PAGE_OFF_W-1:LINE_OFF_W]);
  assign lanes = beat_lanes(addr[LANE_W-1:0], wt.size) & i_wstrb;

  // Merge beat into line half
  always_comb begin
    merged_data = lb_data_r;
    merged_mask = lb_vld_r ? lb_mask_r : '0;
    for (int unsigned lane = 0; lane < HALF_BYTES; lane++) begin
      if (lanes[lane]) begin
        merged_data[(addr[LINE_OFF_W-1]*HALF_BYTES+lane)*8+:8] = i_wdata[lane*8+:8];
        merged_mask[addr[LINE_OFF_W-1]*HALF_BYTES+lane] = 1'b1;
      end
    end
    piece_addr  = lb_vld_r ? lb_addr_r : ((idx == '0) ? wt.first_off : addr);
    piece_beats = (lb_vld_r ? lb_beats_r : '0) + PIECE_BEATS_W'(1);
  end

  // A wrap inside one line is sent from its boundary with its own AWLEN, so
  // that the beats above the boundary are written after an early WLAST. The
  // missing beats carry no strobes.
  assign wrap_in_line = (wt.burst == BURST_WRAP) &&
                        (((page_off_t'(wt.len) + page_off_t'(1)) << wt.size) <= page_off_t'(LINE_BYTES));

  // Drop lines with no bytes
  assign emit      = beat && !drop && visit_end && (merged_mask != '0);
  assign complete  = beat && i_wlast;
  assign wlast_err = beat && !drop && (i_wlast != last_by_len);
  assign wt_pop    = complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_act_r     <= 1'b0;
      g_discard_r <= 1'b0;
      lb_vld_r    <= 1'b0;
    end else if (beat) begin
      g_act_r     <= !complete;
      g_discard_r <= !complete && (g_discard_r || (!drop && last_by_len));
      lb_vld_r    <= !drop && !visit_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      g_addr_r <= addr_next;
      g_idx_r  <= idx + 8'd1;
    end
    if (beat && !drop) begin
      lb_data_r  <= merged_data;
      lb_mask_r  <= merged_mask;
      lb_addr_r  <= piece_addr;
      lb_beats_r <= piece_beats;
    end
  end

  // ==========================================================================
  // Line writes and pieces
  // ==========================================================================

  hly_req_t     line_req;
  hly_unc_req_t piece_req;

  always_comb begin
    line_req        = '0;
    line_req.src    = src_t'(HOST_ID);
    line_req.tag    = tag_t'({1'b1, {(TAG_W - TXN_W - 1) {1'b0}}, wt_idx});
    line_req.op     = wt.bypass ? OP_BYP_WRITE : OP_WRITE;
    line_req.la     = {wt.page, addr[PAGE_OFF_W-1:LINE_OFF_W]};
    line_req.mask   = merged_mask;
    line_req.data   = merged_data;
    line_req.part   = wt.part;
    line_req.nt     = wt.nt;
    line_req.iso    = wt.iso;

    piece_req       = '0;
    piece_req.write = 1'b1;
    piece_req.addr  = {wt.page, piece_addr};
    piece_req.size  = wt.size;
    piece_req.len   = wrap_in_line ? UNC_LEN_W'(wt.len) : UNC_LEN_W'(piece_beats - PIECE_BEATS_W'(1));
    piece_req.tag   = line_req.tag;
    piece_req.data  = merged_data;
    piece_req.strb  = merged_mask;
    piece_req.part  = wt.part;
    piece_req.iso   = wt.iso;
  end

  hly_fifo #(
      .T     (hly_req_t),
      .DEPTH (OUT_DEPTH),
      .BYPASS(1'b0)
  ) u_line_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(emit && !wt.uncached),
      .i_push_data (line_req),
      .o_push_ready(line_push_ready),
      .o_pop_valid (o_req_valid),
      .o_pop_data  (o_req),
      .i_pop_ready (i_req_ready),
      .o_count     (line_count)
  );

  piece_t piece_in;
  logic   piece_valid;
  piece_t piece_head;

  assign piece_in.req  = piece_req;
  assign piece_in.mark = i_unc_rd_count;

  hly_fifo #(
      .T     (piece_t),
      .DEPTH (OUT_DEPTH),
      .BYPASS(1'b0)
  ) u_piece_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(emit && wt.uncached),
      .i_push_data (piece_in),
      .o_push_ready(piece_push_ready),
      .o_pop_valid (piece_valid),
      .o_pop_data  (piece_head),
      .i_pop_ready (i_unc_ready),
      .o_count     (piece_count)
  );

  // Wait for earlier reads
  assign o_unc_valid = piece_valid && (i_unc_rd_sent == piece_head.mark);
  assign o_unc       = piece_head.req;
  assign o_unc_emit  = emit && wt.uncached;

  // ==========================================================================
  // WLAST error report
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      werr_vld_r <= 1'b0;
    end else begin
      werr_vld_r <= wlast_err || (werr_vld_r && !i_err_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wlast_err) begin
      werr_r.cause <= ERR_WLAST;
      werr_r.src   <= ERR_SRC_W'(HOST_ID);
      werr_r.addr  <= wt.addr;
    end
  end

  assign o_err_valid = werr_vld_r;
  assign o_err       = werr_r;

  // ==========================================================================
  // Acknowledgements and B
  // ==========================================================================

  logic                     line_ack;
  txn_idx_t                 line_ack_idx;
  logic                     piece_ack;
  txn_idx_t                 piece_ack_idx;

  logic     [HOST_TXNS-1:0] eligible;
  logic                     bvalid_r;
  logic                     b_load;
  txn_idx_t                 b_pick_r;
  txn_idx_t                 b_pick_nxt;
  logic                     b_pick_vld_r;
  logic     [HOST_TXNS-1:0] b_rest;
  txn_idx_t                 b_pick_loaded;
  txn_idx_t                 b_pick_held;
  txn_idx_t                 b_ptr_nxt;
  txn_idx_t                 b_ptr_r;
  logic                     bhit_r;
  win_idx_t                 bwin_r;
  axi_id_t                  alloc_id;

  assign line_ack      = i_rsp_valid && i_rsp.tag[TAG_WRITE];
  assign line_ack_idx  = i_rsp.tag[TXN_W-1:0];
  assign piece_ack     = i_unc_rsp_valid && i_unc_rsp.write;
  assign piece_ack_idx = i_unc_rsp.tag[TXN_W-1:0];
  assign alloc_id      = i_txn.id;

  always_comb begin
    for (int unsigned txn = 0; txn < HOST_TXNS; txn++) begin
      eligible[txn] = valid_r[txn] && data_done_r[txn] && (pend_r[txn] == '0) && !dep_vld_r[txn];
    end
  end

  // The B pick is registered a cycle ahead, which holds because an eligible write
  // stays eligible until its B is loaded. BREADY reaches only the last multiplexer.
  assign b_load    = (!bvalid_r || i_bready) && b_pick_vld_r;
  assign b_ptr_nxt = b_load ? b_pick_r + txn_idx_t'(1) : b_ptr_r;

  always_comb begin
    b_rest = eligible;
    b_rest[b_pick_r] = 1'b0;
  end

  assign b_pick_loaded = rr_pick(b_rest, b_pick_r + txn_idx_t'(1));
  assign b_pick_held   = rr_pick(eligible, b_ptr_r);
  assign b_pick_nxt    = b_load ? b_pick_loaded : b_pick_held;

  always_comb begin
    valid_nxt     = valid_r;
    pend_nxt      = pend_r;
    data_done_nxt = data_done_r;
    resp_nxt      = resp_r;
    dep_vld_nxt   = dep_vld_r;
    tail_vld_nxt  = tail_vld_r;

    for (int unsigned txn = 0; txn < HOST_TXNS; txn++) begin
      pend_nxt[txn] = pend_r[txn] + pend_t'(emit && (wt_idx == txn_idx_t'(txn)))
                    - pend_t'(line_ack && (line_ack_idx == txn_idx_t'(txn)))
                    - pend_t'(piece_ack && (piece_ack_idx == txn_idx_t'(txn)));
      if (line_ack && (line_ack_idx == txn_idx_t'(txn)) && i_rsp.err) begin
        resp_nxt[txn] = worst_resp(resp_nxt[txn], RESP_SLVERR);
      end
      if (piece_ack && (piece_ack_idx == txn_idx_t'(txn))) begin
        resp_nxt[txn] = worst_resp(resp_nxt[txn], i_unc_rsp.resp);
      end
      if (b_load && dep_vld_r[txn] && (dep_idx_r[txn] == b_pick_r)) begin
        dep_vld_nxt[txn] = 1'b0;
      end
    end

    if (wlast_err) begin
      resp_nxt[wt_idx] = worst_resp(resp_nxt[wt_idx], RESP_SLVERR);
    end
    if (complete) begin
      data_done_nxt[wt_idx] = 1'b1;
    end

    if (b_load) begin
      valid_nxt[b_pick_r] = 1'b0;
      if (tail_idx_r[id_r[b_pick_r]] == b_pick_r) begin
        tail_vld_nxt[id_r[b_pick_r]] = 1'b0;
      end
    end

    if (accept) begin
      valid_nxt[alloc_idx] = 1'b1;
      pend_nxt[alloc_idx] = '0;
      data_done_nxt[alloc_idx] = 1'b0;
      resp_nxt[alloc_idx] = i_txn.err;
      dep_vld_nxt[alloc_idx] = tail_vld_r[alloc_id] && !(b_load && (tail_idx_r[alloc_id] == b_pick_r));
      tail_vld_nxt[alloc_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      pend_r       <= '0;
      data_done_r  <= '0;
      dep_vld_r    <= '0;
      tail_vld_r   <= '0;
      b_ptr_r      <= '0;
      b_pick_vld_r <= 1'b0;
      b_pick_r     <= '0;
      bvalid_r     <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      pend_r       <= pend_nxt;
      data_done_r  <= data_done_nxt;
      dep_vld_r    <= dep_vld_nxt;
      tail_vld_r   <= tail_vld_nxt;
      b_ptr_r      <= b_ptr_nxt;
      b_pick_vld_r <= b_load ? (b_rest != '0) : (eligible != '0);
      b_pick_r     <= b_pick_nxt;
      bvalid_r     <= b_load || (bvalid_r && !i_bready);
    end
  end

  always_ff @(posedge i_clk) begin
    resp_r <= resp_nxt;
    if (accept) begin
      id_r[alloc_idx]      <= alloc_id;
      dep_idx_r[alloc_idx] <= tail_idx_r[alloc_id];
      hit_r[alloc_idx]     <= i_txn.hit;
      win_r[alloc_idx]     <= i_txn.win;
      tail_idx_r[alloc_id] <= alloc_idx;
    end
    if (b_load) begin
      o_bid   <= id_r[b_pick_r];
      o_bresp <= resp_r[b_pick_r];
      bhit_r  <= hit_r[b_pick_r];
      bwin_r  <= win_r[b_pick_r];
    end
  end

  assign o_bvalid     = bvalid_r;
  assign o_done_valid = bvalid_r && i_bready && bhit_r;
  assign o_done_win   = bwin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready ##1 $past(i_rst_n) |-> o_bvalid && $stable({o_bid, o_bresp}));

  a_b_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_load |-> eligible[b_pick_r]);

  a_line_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_ack |-> valid_r[line_ack_idx] && (pend_r[line_ack_idx] != '0));

  a_piece_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_ack |-> valid_r[piece_ack_idx] && (pend_r[piece_ack_idx] != '0));

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wready |-> wt_valid);

  a_gather_owner_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wt_valid |-> valid_r[wt_idx] && !data_done_r[wt_idx]);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !valid_r[alloc_idx]);

  a_emit_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> (wt.uncached ? piece_push_ready : line_push_ready));

  a_pend_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> pend_r[wt_idx] != '1);
`endif

endmodule
