// ============================================================================
// hly_host_port.sv : AXI4 host port adapter
// ============================================================================

module hly_host_port
  import hly_pkg::*;
  import hly_host_pkg::*;
#(
    parameter int unsigned HOST_ID = 0,
    parameter int unsigned SLICES  = FULL_SLICES,
    parameter int unsigned SETS    = FULL_SETS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // AXI AW
    input  logic                         i_awvalid,
    output logic                         o_awready,
    input  logic       [  HOST_ID_W-1:0] i_awid,
    input  logic       [       PA_W-1:0] i_awaddr,
    input  axi_len_t                     i_awlen,
    input  axi_size_t                    i_awsize,
    input  axi_burst_t                   i_awburst,
    input  logic       [HOST_USER_W-1:0] i_awuser,

    // AXI W
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  logic [HOST_DATA_W-1:0] i_wdata,
    input  logic [HOST_STRB_W-1:0] i_wstrb,
    input  logic                   i_wlast,

    // AXI B
    output logic                      o_bvalid,
    input  logic                      i_bready,
    output logic      [HOST_ID_W-1:0] o_bid,
    output axi_resp_t                 o_bresp,

    // AXI AR
    input  logic                         i_arvalid,
    output logic                         o_arready,
    input  logic       [  HOST_ID_W-1:0] i_arid,
    input  logic       [       PA_W-1:0] i_araddr,
    input  axi_len_t                     i_arlen,
    input  axi_size_t                    i_arsize,
    input  axi_burst_t                   i_arburst,
    input  logic       [HOST_USER_W-1:0] i_aruser,

    // AXI R
    output logic                        o_rvalid,
    input  logic                        i_rready,
    output logic      [  HOST_ID_W-1:0] o_rid,
    output logic      [HOST_DATA_W-1:0] o_rdata,
    output axi_resp_t                   o_rresp,
    output logic                        o_rlast,

    // Windows and settings
    input  hly_win_table_t               i_win_active,
    input  hly_shadow_t                  i_win_shadow,
    input  logic           [WINDOWS-1:0] i_win_changed,
    input  logic                         i_commit_pending,
    output logic           [WINDOWS-1:0] o_win_busy,
    input  logic           [  RINGS-1:0] i_ring_overwrite,

    // Line requests and responses
    output logic     o_req_valid,
    output hly_req_t o_req,
    input  logic     i_req_ready,
    input  logic     i_rsp_valid,
    input  hly_rsp_t i_rsp,

    // Bandwidth holds
    input logic [SLICES-1:0][PARTS-1:0] i_at_cap,
    input logic [ PARTS-1:0]            i_rd_hold,

    // Uncached stream
    output logic         o_unc_valid,
    output hly_unc_req_t o_unc,
    input  logic         i_unc_ready,
    input  logic         i_unc_rsp_valid,
    input  hly_unc_rsp_t i_unc_rsp,

    // Error log
    output logic     o_err_valid,
    output hly_err_t o_err
);

  // Uncached stream positions
  unc_seq_t      unc_rd_count_r;
  unc_seq_t      unc_rd_count_nxt;
  unc_seq_t      unc_rd_sent_r;
  unc_seq_t      unc_wr_count_r;
  unc_seq_t      unc_wr_sent_r;
  unc_seq_t      unc_rd_order;
  unc_seq_t      ar_mark_in;
  unc_seq_t      ar_mark;
  ax_wait_t      ar_unc_waiting;

  // ==========================================================================
  // W input register
  // ==========================================================================

  // A beat is taken only while an AW taken at the pins still waits for its
  // WLAST, and only once the write path holds an AW, so a burst runs at one
  // beat per cycle from its first beat.
  logic        w_take;
  logic        w_skid_ready;
  hly_host_w_t w_in;
  logic        w_valid;
  hly_host_w_t w_beat;
  logic        w_ready;
  logic        w_spare_valid;
  hly_host_w_t w_spare;
  aw_open_t    aw_open_r;
  logic        w_burst_open;
  logic        w_last_out;
  logic        w_loaded;
  logic        w_settled;
  logic        unused_w_spare;

  assign w_last_out     = w_valid && w_ready && w_beat.last;
  assign w_burst_open   = (aw_open_r > aw_open_t'(w_valid && w_beat.last));
  assign o_wready       = i_enable && w_skid_ready && w_burst_open && w_loaded;
  assign w_take         = i_wvalid && o_wready;
  assign unused_w_spare = ^w_spare;

  always_comb begin
    w_in      = '0;
    w_in.data = i_wdata;
    w_in.strb = i_wstrb;
    w_in.last = i_wlast;
  end

  hly_host_skid #(
      .T(hly_host_w_t)
  ) u_w_in (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (w_take),
      .i_data       (w_in),
      .o_ready      (w_skid_ready),
      .o_valid      (w_valid),
      .o_data       (w_beat),
      .i_ready      (w_ready),
      .o_spare_valid(w_spare_valid),
      .o_spare_data (w_spare)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
    end else begin
      aw_open_r <= aw_open_r + aw_open_t'(i_awvalid && o_awready) - aw_open_t'(w_last_out);
    end
  end

  // An AR is taken only when every W beat taken before it leaves the register
  // by the end of the cycle. A write piece then reaches the stream no later
  // than the AR handshakes that follow its last beat.
  assign w_settled = (!w_valid || w_ready) && !w_spare_valid;

  // ==========================================================================
  // Address channels
  // ==========================================================================

  logic          ar_valid;
  logic          ar_busy_all;
  logic          ar_busy_valid;
  win_idx_t      ar_busy_win;
  hly_host_txn_t ar_txn;
  logic          ar_ready;
  logic          ar_err_valid;
  hly_err_t      ar_err;
  logic          ar_err_taken;

  logic          aw_valid;
  logic          aw_busy_all;
  logic          aw_busy_valid;
  unc_seq_t      aw_mark;
  ax_wait_t      aw_unc_waiting;
  win_idx_t      aw_busy_win;
  hly_host_txn_t aw_txn;
  logic          aw_ready;
  logic          aw_err_valid;
  hly_err_t      aw_err;
  logic          aw_err_taken;

  hly_host_ax #(
      .ERR_SRC(HOST_ID),
      .STREAM (1'b1)
  ) u_ar (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_take_ok       (w_settled),
      .i_valid         (i_arvalid),
      .o_ready         (o_arready),
      .i_id            (i_arid),
      .i_addr          (i_araddr),
      .i_len           (i_arlen),
      .i_size          (i_arsize),
      .i_burst         (i_arburst),
      .i_user          (i_aruser),
      .i_win_active    (i_win_active),
      .i_win_shadow    (i_win_shadow),
      .i_win_changed   (i_win_changed),
      .i_commit_pending(i_commit_pending),
      .i_ring_overwrite(i_ring_overwrite),
      .i_mark          (ar_mark_in),
      .o_mark          (ar_mark),
      .o_unc_waiting   (ar_unc_waiting),
      .o_valid         (ar_valid),
      .o_busy_all      (ar_busy_all),
      .o_busy_valid    (ar_busy_valid),
      .o_busy_win      (ar_busy_win),
      .o_txn           (ar_txn),
      .i_ready         (ar_ready),
      .o_err_valid     (ar_err_valid),
      .o_err           (ar_err),
      .i_err_taken     (ar_err_taken)
  );

  hly_host_ax #(
      .ERR_SRC(HOST_ID)
  ) u_aw (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_take_ok       (1'b1),
      .i_valid         (i_awvalid),
      .o_ready         (o_awready),
      .i_id            (i_awid),
      .i_addr          (i_awaddr),
      .i_len           (i_awlen),
      .i_size          (i_awsize),
      .i_burst         (i_awburst),
      .i_user          (i_awuser),
      .i_win_active    (i_win_active),
      .i_win_shadow    (i_win_shadow),
      .i_win_changed   (i_win_changed),
      .i_commit_pending(i_commit_pending),
      .i_ring_overwrite(i_ring_overwrite),
      .i_mark          ('0),
      .o_mark          (aw_mark),
      .o_unc_waiting   (aw_unc_waiting),
      .o_valid         (aw_valid),
      .o_busy_all      (aw_busy_all),
      .o_busy_valid    (aw_busy_valid),
      .o_busy_win      (aw_busy_win),
      .o_txn           (aw_txn),
      .i_ready         (aw_ready),
      .o_err_valid     (aw_err_valid),
      .o_err           (aw_err),
      .i_err_taken     (aw_err_taken)
  );

  // ==========================================================================
  // Read path
  // ==========================================================================

  logic         rtxn_ok;
  txn_idx_t     rtxn_idx;
  logic         rd_req_valid;
  hly_req_t     rd_req;
  logic         rd_req_ready;
  logic         rd_unc_valid;
  hly_unc_req_t rd_unc;
  logic         rd_unc_ready;
  logic         rd_unc_done;
  logic         slot_ok;
  slot_t        slot;
  logic         alloc_valid;
  txn_idx_t     alloc_txn;
  logic         alloc_uncached;
  logic         alloc_first;
  logic         alloc_last;
  logic         rd_done_valid;
  win_idx_t     rd_done_win;

  hly_host_rd #(
      .HOST_ID(HOST_ID)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_txn_valid     (ar_valid),
      .i_txn           (ar_txn),
      .o_txn_ready     (ar_ready),
      .i_rtxn_ok       (rtxn_ok),
      .i_rtxn_idx      (rtxn_idx),
      .o_req_valid     (rd_req_valid),
      .o_req           (rd_req),
      .i_req_ready     (rd_req_ready),
      .o_unc_valid     (rd_unc_valid),
      .o_unc           (rd_unc),
      .i_unc_ready     (rd_unc_ready),
      .o_unc_done      (rd_unc_done),
      .i_unc_wr_count  (ar_mark),
      .i_unc_wr_sent   (unc_wr_sent_r),
      .i_slot_ok       (slot_ok),
      .i_slot          (slot),
      .o_alloc_valid   (alloc_valid),
      .o_alloc_txn     (alloc_txn),
      .o_alloc_uncached(alloc_uncached),
      .o_alloc_first   (alloc_first),
      .o_alloc_last    (alloc_last)
  );

  hly_host_rob u_rob (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_txn_ok        (rtxn_ok),
      .o_txn_idx       (rtxn_idx),
      .i_accept        (ar_valid && ar_ready),
      .i_txn           (ar_txn),
      .o_slot_ok       (slot_ok),
      .o_slot          (slot),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_txn     (alloc_txn),
      .i_alloc_uncached(alloc_uncached),
      .i_alloc_first   (alloc_first),
      .i_alloc_last    (alloc_last),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .i_unc_rsp_valid (i_unc_rsp_valid),
      .i_unc_rsp       (i_unc_rsp),
      .o_rvalid        (o_rvalid),
      .i_rready        (i_rready),
      .o_rid           (o_rid),
      .o_rdata         (o_rdata),
      .o_rresp         (o_rresp),
      .o_rlast         (o_rlast),
      .o_done_valid    (rd_done_valid),
      .o_done_win      (rd_done_win)
  );

  // ==========================================================================
  // Write path
  // ==========================================================================

  logic         wr_req_valid;
  hly_req_t     wr_req;
  logic         wr_req_ready;
  logic         wr_unc_valid;
  hly_unc_req_t wr_unc;
  logic         wr_unc_ready;
  logic         wr_unc_emit;
  logic         w_err_valid;
  hly_err_t     w_err;
  logic         w_err_taken;
  logic         wr_done_valid;
  win_idx_t     wr_done_win;

  hly_host_wr #(
      .HOST_ID(HOST_ID)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_enable),
      .i_txn_valid    (aw_valid),
      .i_txn          (aw_txn),
      .o_txn_ready    (aw_ready),
      .i_wvalid       (w_valid),
      .o_wready       (w_ready),
      .o_w_loaded     (w_loaded),
      .i_wdata        (w_beat.data),
      .i_wstrb        (w_beat.strb),
      .i_wlast        (w_beat.last),
      .o_bvalid       (o_bvalid),
      .i_bready       (i_bready),
      .o_bid          (o_bid),
      .o_bresp        (o_bresp),
      .o_req_valid    (wr_req_valid),
      .o_req          (wr_req),
      .i_req_ready    (wr_req_ready),
      .o_unc_valid    (wr_unc_valid),
      .o_unc          (wr_unc),
      .i_unc_ready    (wr_unc_ready),
      .o_unc_emit     (wr_unc_emit),
      .i_unc_rd_count (unc_rd_order),
      .i_unc_rd_sent  (unc_rd_sent_r),
      .i_rsp_valid    (i_rsp_valid),
      .i_rsp          (i_rsp),
      .i_unc_rsp_valid(i_unc_rsp_valid),
      .i_unc_rsp      (i_unc_rsp),
      .o_err_valid    (w_err_valid),
      .o_err          (w_err),
      .i_err_taken    (w_err_taken),
      .o_done_valid   (wr_done_valid),
      .o_done_win     (wr_done_win)
  );

  // ==========================================================================
  // Uncached stream order
  // ==========================================================================

  // A read joins the stream at its AR handshake and a write piece when its last
  // beat leaves the W register. A piece emitted in an AR handshake cycle goes first.
  logic rd_unc_accept;
  logic unused_aw_stream;

  assign rd_unc_accept    = ar_valid && ar_ready && ar_txn.uncached && (ar_txn.err == RESP_OKAY);
  assign unc_rd_count_nxt = unc_rd_count_r + unc_seq_t'(rd_unc_accept);
  assign unc_rd_order     = unc_rd_count_nxt + unc_seq_t'(ar_unc_waiting);
  assign ar_mark_in       = unc_wr_count_r + unc_seq_t'(wr_unc_emit);
  assign unused_aw_stream = ^{aw_mark, aw_unc_waiting};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unc_rd_count_r <= '0;
      unc_rd_sent_r  <= '0;
      unc_wr_count_r <= '0;
      unc_wr_sent_r  <= '0;
    end else begin
      unc_rd_count_r <= unc_rd_count_nxt;
      unc_rd_sent_r  <= unc_rd_sent_r + unc_seq_t'(rd_unc_done);
      unc_wr_count_r <= unc_wr_count_r + unc_seq_t'(wr_unc_emit);
      unc_wr_sent_r  <= unc_wr_sent_r + unc_seq_t'(wr_unc_valid && wr_unc_ready);
    end
  end

  // ==========================================================================
  // Bandwidth holds
  // ==========================================================================

  // A line request waits while its slice is at the held-fill cap for its
  // partition, and a read piece while its partition's reads are held. Each
  // stream stays in order behind its held head, and the write pieces behind
  // a held read piece wait on the stream count.
  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned SLICE_W = (SLICES > 1) ? SB : 1;

  typedef logic [SLICE_W-1:0] slice_idx_t;

  logic rd_req_capped;
  logic wr_req_capped;
  logic rd_unc_held;

  assign rd_req_capped = i_at_cap[slice_idx_t'(slice_of(rd_req.la, SB, XB))][rd_req.part];
  assign wr_req_capped = i_at_cap[slice_idx_t'(slice_of(wr_req.la, SB, XB))][wr_req.part];
  assign rd_unc_held   = i_rd_hold[rd_unc.part];

  // ==========================================================================
  // Request and uncached outputs
  // ==========================================================================

  hly_host_mux #(
      .T(hly_req_t)
  ) u_req_mux (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a_valid(rd_req_valid),
      .i_a_hold (rd_req_capped),
      .i_a_data (rd_req),
      .o_a_ready(rd_req_ready),
      .i_b_valid(wr_req_valid),
      .i_b_hold (wr_req_capped),
      .i_b_data (wr_req),
      .o_b_ready(wr_req_ready),
      .o_valid  (o_req_valid),
      .o_data   (o_req),
      .i_ready  (i_req_ready)
  );

  // Uncached stream entry
  hly_host_mux #(
      .T(hly_unc_req_t)
  ) u_unc_mux (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a_valid(rd_unc_valid),
      .i_a_hold (rd_unc_held),
      .i_a_data (rd_unc),
      .o_a_ready(rd_unc_ready),
      .i_b_valid(wr_unc_valid),
      .i_b_hold (1'b0),
      .i_b_data (wr_unc),
      .o_b_ready(wr_unc_ready),
      .o_valid  (o_unc_valid),
      .o_data   (o_unc),
      .i_ready  (i_unc_ready)
  );

  // ==========================================================================
  // Error log output
  // ==========================================================================

  // Each source refills its slot no sooner than the cycle after it is taken,
  // so the fixed order cannot starve the later sources.
  logic     err_valid_r;
  hly_err_t err_r;

  assign ar_err_taken = ar_err_valid;
  assign aw_err_taken = aw_err_valid && !ar_err_valid;
  assign w_err_taken  = w_err_valid && !ar_err_valid && !aw_err_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= ar_err_valid || aw_err_valid || w_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_err_valid) begin
      err_r <= ar_err;
    end else if (aw_err_valid) begin
      err_r <= aw_err;
    end else if (w_err_valid) begin
      err_r <= w_err;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ==========================================================================
  // Transactions in flight per window
  // ==========================================================================

  logic [WINDOWS-1:0][WIN_CNT_W:0] win_cnt_r;
  logic [WINDOWS-1:0][WIN_CNT_W:0] win_cnt_nxt;
  logic                            rd_accept;
  logic                            wr_accept;

  assign rd_accept = ar_valid && ar_ready && ar_txn.hit;
  assign wr_accept = aw_valid && aw_ready && aw_txn.hit;


  always_comb begin
    for (int unsigned win = 0; win < WINDOWS; win++) begin
      win_cnt_nxt[win] = win_cnt_r[win]
                       + (WIN_CNT_W + 1)'(rd_accept && (ar_txn.win == win_idx_t'(win)))
                       + (WIN_CNT_W + 1)'(wr_accept && (aw_txn.win == win_idx_t'(win)))
                       - (WIN_CNT_W + 1)'(rd_done_valid && (rd_done_win == win_idx_t'(win)))
                       - (WIN_CNT_W + 1)'(wr_done_valid && (wr_done_win == win_idx_t'(win)));
      o_win_busy[win] = (win_cnt_r[win] != '0) || ar_busy_all || aw_busy_all ||
                        (ar_busy_valid && (ar_busy_win == win_idx_t'(win))) ||
                        (aw_busy_valid && (aw_busy_win == win_idx_t'(win)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_cnt_r <= '0;
    end else begin
      win_cnt_r <= win_cnt_nxt;
    end
  end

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

  a_req_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> o_req.src == src_t'(HOST_ID));

  a_rsp_ours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> i_rsp.src == src_t'(HOST_ID));

  a_no_ready_before_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_awready && !o_arready && !o_wready);

  a_unc_sent_behind_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (unc_seq_t'(unc_rd_count_r - unc_rd_sent_r) <= unc_seq_t'(HOST_TXNS)) &&
      (unc_seq_t'(unc_wr_count_r - unc_wr_sent_r) <= unc_seq_t'(4)));

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> aw_open_r != '0);

  a_wready_from_flop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wready == (i_enable && !w_spare_valid && w_loaded && (aw_open_r > aw_open_t'(w_valid && w_beat.last))));

  a_ar_behind_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arvalid && o_arready |-> !w_spare_valid && (!w_valid || w_ready));

  a_aw_open_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_open_r <= aw_open_t'(HOST_TXNS + 4)) && (!w_last_out || (aw_open_r != '0)));

  // Bandwidth holds
  a_capped_rd_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_req_valid && rd_req_ready |->
      !i_at_cap[slice_idx_t'(slice_of(rd_req.la, SB, XB))][rd_req.part]);

  a_capped_wr_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_req_valid && wr_req_ready |->
      !i_at_cap[slice_idx_t'(slice_of(wr_req.la, SB, XB))][wr_req.part]);

  a_held_piece_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_unc_valid && rd_unc_ready |-> !i_rd_hold[rd_unc.part]);

  // One stream head at a time, so a held read piece holds every piece behind it
  a_stream_one_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_unc_valid && wr_unc_valid));

  a_no_count_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_done_valid |-> win_cnt_r[rd_done_win] != '0) and
      (wr_done_valid |-> win_cnt_r[wr_done_win] != '0));
`endif

endmodule
