// ============================================================================
// hly_mem_wr.sv : memory port write coalescing, issue and acks
// ============================================================================

module hly_mem_wr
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

    // Slice write-backs and acks
    input  logic        [NS-1:0] i_wr_valid,
    input  hly_mem_wr_t [NS-1:0] i_wr,
    output logic        [NS-1:0] o_wr_ready,
    output logic        [NS-1:0] o_wr_ack_valid,
    output hly_wr_ack_t [NS-1:0] o_wr_ack,

    // Uncached write pieces
    input  logic         [UNC_STREAMS-1:0] i_unc_valid,
    input  hly_unc_req_t [UNC_STREAMS-1:0] i_unc,
    output logic         [UNC_STREAMS-1:0] o_unc_take,
    output logic         [UNC_STREAMS-1:0] o_unc_busy,
    output logic         [UNC_STREAMS-1:0] o_unc_rsp_valid,
    output hly_unc_rsp_t [UNC_STREAMS-1:0] o_unc_rsp,

    // Regulation
    input  part_vec_t i_wr_low,
    output part_vec_t o_aw_charge,
    output part_vec_t o_w_charge,

    // AXI4 write channels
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

    output logic     o_err_valid,
    input  logic     i_err_ready,
    output hly_err_t o_err
);

  localparam int unsigned SL_W = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned AW_SRCS = SLOTS + UNC_STREAMS;
  localparam int unsigned JOBS = 1 << $clog2(SLOTS + UNC_STREAMS);
  localparam int unsigned STRM_W = $clog2(UNC_STREAMS);
  localparam int unsigned LINES = BLOCK_LINES;
  localparam int unsigned W_DEPTH = 3;
  localparam int unsigned W_CNT_W = $clog2(W_DEPTH + 1);

  typedef logic [SL_W-1:0] slice_idx_t;
  typedef logic [MEM_WR_IDS-1:0] id_vec_t;
  typedef logic [W_CNT_W:0] w_sum_t;

  // W work in AW order
  typedef struct packed {
    logic                                             stream;
    logic [((SLOT_W > STRM_W) ? SLOT_W : STRM_W)-1:0] idx;
    beat_t                                            first;
    beat_t                                            last;
    logic                                             single;
  } wjob_t;

  // Write-back burst awaiting B
  typedef struct packed {
    pos_vec_t                    valid;
    slice_idx_t [LINES-1:0]      slice;
    logic [LINES-1:0][WBB_W-1:0] wbb;
    la_t                         la;
  } wctx_t;

  // Uncached piece awaiting B
  typedef struct packed {
    tag_t tag;
    pa_t  addr;
  } unc_wait_t;

  // ==========================================================================
  // Write-back slots
  // ==========================================================================

  logic          [      SLOTS-1:0]            slot_ready;
  logic          [      SLOTS-1:0]            slot_iso;
  logic          [      SLOTS-1:0]            slot_low;
  part_t                                      beat_part;
  pos_vec_t                                   issue_run;
  block_t                                     issue_block;
  slice_idx_t    [      LINES-1:0]            issue_slice;
  logic          [      LINES-1:0][WBB_W-1:0] issue_wbb;
  line_t                                      beat_data;
  mask_t                                      beat_mask;
  logic                                       slot_beat;

  // ==========================================================================
  // AW arbitration
  // ==========================================================================

  logic          [    AW_SRCS-1:0]            aw_req;
  logic          [    AW_SRCS-1:0]            aw_iso;
  logic          [    AW_SRCS-1:0]            aw_low;
  logic          [    AW_SRCS-1:0]            aw_gnt;
  logic                                       aw_push_ready;
  logic                                       job_push_ready;
  logic                                       issue;
  logic                                       issue_slot;
  logic          [     SLOT_W-1:0]            issue_slot_idx;
  hly_mem_addr_t                              aw_entry;
  hly_mem_addr_t                              aw_head;
  wjob_t                                      job_entry;
  logic          [UNC_STREAMS-1:0]            aw_sent_r;
  logic          [UNC_STREAMS-1:0]            aw_sent_nxt;
  logic          [UNC_STREAMS-1:0]            wait_push;
  logic          [UNC_STREAMS-1:0]            wait_push_ready;
  id_vec_t                                    free_r;
  id_vec_t                                    free_nxt;
  logic          [    WR_ID_W-1:0]            alloc_id;
  logic          [ INFLIGHT_W-1:0]            inflight_r;
  logic          [ INFLIGHT_W-1:0]            inflight_nxt;
  pos_t                                       issue_first;
  pos_t                                       issue_last;
  logic                                       id_avail;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      aw_req[slot] = slot_ready[slot] && id_avail;
      aw_iso[slot] = slot_iso[slot];
      aw_low[slot] = slot_low[slot];
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      aw_req[SLOTS+stream] = i_unc_valid[stream] && !aw_sent_r[stream] && wait_push_ready[stream];
      aw_iso[SLOTS+stream] = i_unc[stream].iso;
      aw_low[SLOTS+stream] = i_wr_low[i_unc[stream].part];
    end
  end

  hly_arb #(
      .N(AW_SRCS)
  ) u_aw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (aw_req),
      .i_iso      (aw_iso),
      .i_low      (aw_low),
      .i_age_limit(i_cfg.age_limit),
      .i_take     (issue),
      .o_gnt      (aw_gnt),
      .o_gnt_idx  ()
  );

  always_comb begin
    alloc_id = '0;
    for (int idx = MEM_WR_IDS - 1; idx >= 0; idx--) begin
      if (free_r[idx]) begin
        alloc_id = WR_ID_W'(idx);
      end
    end
  end

  assign id_avail = (free_r != '0);
  assign issue = (|aw_req) && aw_push_ready && job_push_ready && (inflight_r < INFLIGHT_W'(MEM_WR_IDS));
  assign issue_slot = issue && (|aw_gnt[SLOTS-1:0]);
  always_comb begin
    issue_slot_idx = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (aw_gnt[slot]) begin
        issue_slot_idx |= SLOT_W'(slot);
      end
    end
  end

  assign issue_first = first_pos(issue_run);
  assign issue_last  = last_pos(issue_run);
  assign wait_push   = issue ? aw_gnt[AW_SRCS-1:SLOTS] : '0;

  always_comb begin
    aw_entry         = '0;
    aw_entry.id      = mem_id_t'(alloc_id);
    aw_entry.addr    = {issue_block, issue_first, {LINE_OFF_W{1'b0}}};
    aw_entry.len     = AXI_LEN_W'(issue_last - issue_first);
    aw_entry.size    = SIZE_LINE;
    job_entry        = '0;
    job_entry.idx    = $bits(job_entry.idx)'(issue_slot_idx);
    job_entry.first  = beat_t'(issue_first);
    job_entry.last   = beat_t'(issue_last);
    job_entry.single = (issue_first == issue_last);
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      if (aw_gnt[SLOTS+stream]) begin
        aw_entry.id      = unc_id(stream);
        aw_entry.addr    = i_unc[stream].addr;
        aw_entry.len     = AXI_LEN_W'(i_unc[stream].len);
        aw_entry.size    = i_unc[stream].size;
        aw_entry.charge  = part_bit(i_unc[stream].part);
        job_entry.stream = 1'b1;
        job_entry.idx    = $bits(job_entry.idx)'(stream);
        job_entry.first  = '0;
        job_entry.last   = beat_t'(i_unc[stream].len);
        job_entry.single = (beat_t'(i_unc[stream].len) == '0);
      end
    end
  end

  hly_fifo #(
      .T     (hly_mem_addr_t),
      .DEPTH (2),
      .BYPASS(1'b0)
  ) u_aw_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .i_push_data (aw_entry),
      .o_push_ready(aw_push_ready),
      .o_pop_valid (o_awvalid),
      .o_pop_data  (aw_head),
      .i_pop_ready (i_awready),
      .o_count     ()
  );

  assign o_awid    = aw_head.id;
  assign o_awaddr  = aw_head.addr;
  assign o_awlen   = aw_head.len;
  assign o_awsize  = aw_head.size;
  assign o_awburst = BURST_INCR;

  // An uncached piece counts one line at AW, whatever its beats
  assign o_aw_charge = (o_awvalid && i_awready) ? aw_head.charge : '0;

  // Burst context by write ID
  wctx_t ctx_r[MEM_WR_IDS];

  always_ff @(posedge i_clk) begin
    if (issue_slot) begin
      ctx_r[alloc_id].valid <= issue_run;
      ctx_r[alloc_id].slice <= issue_slice;
      ctx_r[alloc_id].wbb   <= issue_wbb;
      ctx_r[alloc_id].la    <= {issue_block, issue_first};
    end
  end

  // ==========================================================================
  // W beats
  // ==========================================================================

  logic                         job_valid;
  wjob_t                        job_head;
  logic                         job_pop;
  logic                         job_load;
  logic                         job_next_valid;
  wjob_t                        job_next;
  beat_t                        wbeat_r;
  beat_t                        wbeat_nxt;
  logic                         wlast_r;
  logic                         wlast_nxt;
  logic                         unused_job;
  logic                         w_push_ready;
  logic                         w_push;
  logic           [W_CNT_W-1:0] w_count;
  hly_mem_wbeat_t               w_entry;
  hly_mem_wbeat_t               w_head;
  logic           [ SLOT_W-1:0] job_slot;
  logic           [ STRM_W-1:0] job_stream;
  pos_t                         job_pos;
  logic                         w_room;
  logic                         beat_go;
  logic                         fetch_valid_r;
  logic                         fetch_stream_r;
  logic           [ STRM_W-1:0] fetch_idx_r;
  beat_t                        fetch_beat_r;
  logic                         fetch_last_r;
  part_vec_t                    fetch_charge_r;

  // Registered job queue head
  hly_fifo_reg #(
      .T    (wjob_t),
      .DEPTH(JOBS)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .i_push_data (job_entry),
      .o_push_ready(job_push_ready),
      .o_pop_valid (job_valid),
      .o_pop_data  (job_head),
      .i_pop_ready (job_pop),
      .o_next_valid(job_next_valid),
      .o_next_data (job_next),
      .o_count     ()
  );

  // A beat is fetched a cycle before it enters the W queue, because slot lines come
  // from a register file. The queue is three deep to keep one beat a cycle.
  assign w_room     = (w_sum_t'(w_count) + w_sum_t'(fetch_valid_r)) < w_sum_t'(W_DEPTH);
  assign job_slot   = SLOT_W'(job_head.idx);
  assign job_stream = STRM_W'(job_head.idx);
  assign job_pos    = POS_W'(wbeat_r);
  assign beat_go    = job_valid && w_room;
  assign slot_beat  = beat_go && !job_head.stream;
  assign job_pop    = beat_go && wlast_r;
  assign job_load   = (!job_valid || job_pop) && job_next_valid;

  // Job fields left unread
  assign unused_job = ^{job_head.single, job_next.stream, job_next.idx, job_next.last};

  // The beat position and last flag are loaded from the next head into flops, because
  // the head fans out to every slot and an adder behind it missed the clock.
  always_comb begin
    wbeat_nxt = wbeat_r;
    wlast_nxt = wlast_r;
    if (job_load) begin
      wbeat_nxt = job_next.first;
      wlast_nxt = job_next.single;
    end else if (beat_go && !job_pop) begin
      wbeat_nxt = wbeat_r + beat_t'(1);
      wlast_nxt = (wbeat_nxt == job_head.last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= beat_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      fetch_stream_r <= job_head.stream;
      fetch_idx_r    <= job_stream;
      fetch_beat_r   <= wbeat_r;
      fetch_last_r   <= wlast_r;
      fetch_charge_r <= job_head.stream ? '0 : part_bit(beat_part);
    end
  end

  // Stream data held at source
  assign w_push = fetch_valid_r;

  always_comb begin
    w_entry.last   = fetch_last_r;
    w_entry.charge = fetch_charge_r;
    if (fetch_stream_r) begin
      w_entry.data = i_unc[fetch_idx_r].data;
      w_entry.strb = i_unc[fetch_idx_r].strb &
          beat_lanes(i_unc[fetch_idx_r].addr[LINE_OFF_W-1:0], i_unc[fetch_idx_r].size, fetch_beat_r);
    end else begin
      w_entry.data = beat_data;
      w_entry.strb = beat_mask;
    end
  end

  hly_fifo #(
      .T     (hly_mem_wbeat_t),
      .DEPTH (W_DEPTH),
      .BYPASS(1'b0)
  ) u_w_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_push),
      .i_push_data (w_entry),
      .o_push_ready(w_push_ready),
      .o_pop_valid (o_wvalid),
      .o_pop_data  (w_head),
      .i_pop_ready (i_wready),
      .o_count     (w_count)
  );

  assign o_wdata = w_head.data;
  assign o_wstrb = w_head.strb;
  assign o_wlast = w_head.last;

  // A write-back counts one line a beat
  assign o_w_charge = (o_wvalid && i_wready) ? w_head.charge : '0;

  // Stream piece leaves source
  always_comb begin
    o_unc_take  = '0;
    aw_sent_nxt = aw_sent_r | wait_push;
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      if (w_push && fetch_stream_r && fetch_last_r && (fetch_idx_r == STRM_W'(stream))) begin
        o_unc_take[stream]  = 1'b1;
        aw_sent_nxt[stream] = 1'b0;
      end
    end
  end

  hly_mem_coal #(
      .NS   (NS),
      .SLOTS(SLOTS)
  ) u_coal (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_wr_low     (i_wr_low),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (i_wr),
      .o_wr_ready   (o_wr_ready),
      .o_ready      (slot_ready),
      .o_iso        (slot_iso),
      .o_low        (slot_low),
      .i_issue      (issue_slot),
      .i_issue_slot (issue_slot_idx),
      .o_issue_run  (issue_run),
      .o_issue_block(issue_block),
      .o_issue_slice(issue_slice),
      .o_issue_wbb  (issue_wbb),
      .i_beat       (slot_beat),
      .i_beat_slot  (job_slot),
      .i_beat_pos   (job_pos),
      .o_beat_part  (beat_part),
      .o_beat_data  (beat_data),
      .o_beat_mask  (beat_mask)
  );

  // ==========================================================================
  // B capture and acknowledgement
  // ==========================================================================

  logic                                                 b_valid_r;
  logic      [   MEM_ID_W-1:0]                          b_id_r;
  axi_resp_t                                            b_resp_r;
  logic                                                 b_wb;
  logic                                                 b_unc;
  logic      [    WR_ID_W-1:0]                          b_wr_id;
  logic      [     STRM_W-1:0]                          b_stream;
  wctx_t                                                b_ctx;
  unc_wait_t [UNC_STREAMS-1:0]                          wait_head;
  logic      [UNC_STREAMS-1:0]                          wait_valid;
  logic      [UNC_STREAMS-1:0]                          wait_pop;
  logic      [UNC_STREAMS-1:0][$clog2(UNC_DEPTH+1)-1:0] wait_count;

  // Every ack has room reserved, so B stops only when the uncached error queue could
  // fill. BREADY counts itself as a taken response, because BVALID must reach its
  // first flop through nothing but the handshake.
  localparam int unsigned UNC_ERRS = 4;
  localparam int unsigned AHEAD_W = $clog2(UNC_ERRS + 1) + 2;

  logic                          bready_r;
  logic                          unc_err_push;
  logic [$clog2(UNC_ERRS+1)-1:0] unc_err_count;
  logic [           AHEAD_W-1:0] unc_err_ahead;

  assign unc_err_ahead = AHEAD_W'(unc_err_count) + AHEAD_W'(unc_err_push) + AHEAD_W'(bready_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= (unc_err_ahead < AHEAD_W'(UNC_ERRS));
    end
  end

  assign o_bready = bready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= i_bvalid && bready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && bready_r) begin
      b_id_r   <= i_bid;
      b_resp_r <= i_bresp;
    end
  end

  assign b_wb     = b_valid_r && (int'(b_id_r) < MEM_WR_IDS);
  assign b_unc    = b_valid_r && (int'(b_id_r) >= MEM_WR_IDS);
  assign b_wr_id  = b_id_r[WR_ID_W-1:0];
  assign b_stream = STRM_W'(b_id_r - mem_id_t'(MEM_WR_IDS));
  assign b_ctx    = ctx_r[b_wr_id];

  logic     [   WR_ID_W-1:0] log_id;
  pos_t                      log_pos;
  logic                      log_free;
  logic     [MEM_WR_IDS-1:0] log_busy;
  hly_err_t                  unc_err;

  // Write IDs in flight
  always_comb begin
    free_nxt = free_r;
    if (issue_slot) begin
      free_nxt[alloc_id] = 1'b0;
    end
    if (b_wb && !b_resp_r[1]) begin
      free_nxt[b_wr_id] = 1'b1;
    end
    if (log_free) begin
      free_nxt[log_id] = 1'b1;
    end
    inflight_nxt = inflight_r;
    if (issue && !b_valid_r) begin
      inflight_nxt = inflight_r + INFLIGHT_W'(1);
    end else if (!issue && b_valid_r) begin
      inflight_nxt = inflight_r - INFLIGHT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '1;
      inflight_r <= '0;
      aw_sent_r  <= '0;
      wbeat_r    <= '0;
      wlast_r    <= 1'b0;
    end else begin
      free_r     <= free_nxt;
      inflight_r <= inflight_nxt;
      aw_sent_r  <= aw_sent_nxt;
      wbeat_r    <= wbeat_nxt;
      wlast_r    <= wlast_nxt;
    end
  end

  hly_mem_wr_ack #(
      .NS(NS)
  ) u_ack (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_b_valid     (b_wb),
      .i_b_err       (b_resp_r[1]),
      .i_b_lines     (b_ctx.valid),
      .i_b_slice     (b_ctx.slice),
      .i_b_wbb       (b_ctx.wbb),
      .o_wr_ack_valid(o_wr_ack_valid),
      .o_wr_ack      (o_wr_ack)
  );

  // ==========================================================================
  // Pieces waiting for B
  // ==========================================================================

  logic [UNC_STREAMS-1:0] done_r;
  tag_t [UNC_STREAMS-1:0] done_tag_r;
  axi_resp_t [UNC_STREAMS-1:0] done_resp_r;

  for (genvar stream = 0; stream < UNC_STREAMS; stream++) begin : g_unc
    unc_wait_t wait_in;

    assign wait_in.tag  = i_unc[stream].tag;
    assign wait_in.addr = i_unc[stream].addr;

    hly_fifo #(
        .T     (unc_wait_t),
        .DEPTH (UNC_DEPTH),
        .BYPASS(1'b0)
    ) u_wait_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(wait_push[stream]),
        .i_push_data (wait_in),
        .o_push_ready(wait_push_ready[stream]),
        .o_pop_valid (wait_valid[stream]),
        .o_pop_data  (wait_head[stream]),
        .i_pop_ready (wait_pop[stream]),
        .o_count     (wait_count[stream])
    );

    assign o_unc_busy[stream] = (wait_count[stream] != '0);
    assign wait_pop[stream]   = b_unc && (b_stream == STRM_W'(stream));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_r[stream] <= 1'b0;
      end else begin
        done_r[stream] <= wait_pop[stream];
      end
    end

    always_ff @(posedge i_clk) begin
      if (wait_pop[stream]) begin
        done_tag_r[stream]  <= wait_head[stream].tag;
        done_resp_r[stream] <= b_resp_r;
      end
    end

    assign o_unc_rsp_valid[stream] = done_r[stream];
    assign o_unc_rsp[stream].write = 1'b1;
    assign o_unc_rsp[stream].tag   = done_tag_r[stream];
    assign o_unc_rsp[stream].data  = '0;
    assign o_unc_rsp[stream].resp  = done_resp_r[stream];

`ifndef SYNTHESIS
    a_b_has_piece :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_pop[stream] |-> wait_valid[stream]);
`endif
  end

  // ==========================================================================
  // Errors
  // ==========================================================================

  assign unc_err_push  = b_unc && b_resp_r[1];
  assign unc_err.cause = ERR_MEM_WR;
  assign unc_err.src   = ERR_SRC_W'(PORT_ID * UNC_STREAMS) + ERR_SRC_W'(b_stream);
  assign unc_err.addr  = wait_head[b_stream].addr;

  hly_mem_wr_err #(
      .PORT_ID (PORT_ID),
      .NS      (NS),
      .UNC_ERRS(UNC_ERRS)
  ) u_err (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wb_fail  (b_wb && b_resp_r[1]),
      .i_wb_id    (b_wr_id),
      .i_wb_lines (b_ctx.valid),
      .i_unc_fail (unc_err_push),
      .i_unc_err  (unc_err),
      .o_unc_count(unc_err_count),
      .o_log_id   (log_id),
      .o_log_pos  (log_pos),
      .i_log_slice(ctx_r[log_id].slice[log_pos]),
      .i_log_block(ctx_r[log_id].la[LA_W-1:2]),
      .o_log_free (log_free),
      .o_log_busy (log_busy),
      .o_err_valid(o_err_valid),
      .i_err_ready(i_err_ready),
      .o_err      (o_err)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready ##1 $past(i_rst_n) |-> o_awvalid && $stable(aw_head));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready ##1 $past(i_rst_n) |-> o_wvalid && $stable(w_head));

  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_push |-> w_push_ready);

  a_wbeat_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid |-> (wbeat_r >= job_head.first) && (wbeat_r <= job_head.last));

  a_wlast_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> wlast_r == (wbeat_r == job_head.last));

  a_fetch_source_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_push && fetch_stream_r |-> i_unc_valid[fetch_idx_r] && aw_sent_r[fetch_idx_r]);

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= INFLIGHT_W'(MEM_WR_IDS));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_slot |-> free_r[alloc_id]);

  a_wr_id_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_wb |-> !free_r[b_wr_id]);

  a_unc_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_unc |-> int'(b_id_r) < MEM_WR_IDS + UNC_STREAMS);

  // Busy write ID accounting
  logic [INFLIGHT_W:0] busy_ids;
  logic [INFLIGHT_W:0] logging_ids;
  logic [INFLIGHT_W:0] unc_writes;

  always_comb begin
    busy_ids    = '0;
    logging_ids = '0;
    unc_writes  = '0;
    for (int unsigned idx = 0; idx < MEM_WR_IDS; idx++) begin
      busy_ids += (INFLIGHT_W + 1)'(!free_r[idx]);
      logging_ids += (INFLIGHT_W + 1)'(log_busy[idx]);
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      unc_writes += (INFLIGHT_W + 1)'(wait_count[stream]);
    end
  end

  a_free_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_ids == (INFLIGHT_W + 1)'(inflight_r) - unc_writes + logging_ids);

  // Isochronous writes first, over-budget ones last
  logic        [AW_SRCS-1:0] aw_taken;
  logic        [AW_SRCS-1:0] aw_older;
  logic        [AW_SRCS-1:0] aw_up;
  logic        [AW_SRCS-1:0] aw_down;
  int unsigned               aw_wait      [AW_SRCS];
  int unsigned               aw_gnt_wait;

  assign aw_taken = issue ? aw_gnt : '0;

  always_ff @(posedge i_clk) begin
    for (int unsigned idx = 0; idx < AW_SRCS; idx++) begin
      if (!i_rst_n || !aw_req[idx] || aw_taken[idx]) begin
        aw_wait[idx] <= 0;
      end else begin
        aw_wait[idx] <= aw_wait[idx] + 1;
      end
    end
  end

  always_comb begin
    aw_gnt_wait = 0;
    for (int unsigned idx = 0; idx < AW_SRCS; idx++) begin
      if (aw_gnt[idx]) begin
        aw_gnt_wait = aw_wait[idx];
      end
    end
    for (int unsigned idx = 0; idx < AW_SRCS; idx++) begin
      aw_older[idx] = aw_req[idx] && !aw_up[idx] && (aw_wait[idx] > aw_gnt_wait);
    end
  end

  assign aw_up   = aw_iso & ~aw_low;
  assign aw_down = aw_low & ~u_aw_arb.aged_r;

  // Arbiter classes from the slots and the stream heads
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_class
    a_slot_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        aw_req[slot] |-> (u_aw_arb.i_iso[slot] == slot_iso[slot]) &&
        (u_aw_arb.i_low[slot] == slot_low[slot]));
  end

  for (genvar stream = 0; stream < UNC_STREAMS; stream++) begin : g_unc_class
    a_unc_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        aw_req[SLOTS+stream] |-> (u_aw_arb.i_iso[SLOTS+stream] == i_unc[stream].iso) &&
        (u_aw_arb.i_low[SLOTS+stream] == i_wr_low[i_unc[stream].part]));
  end

  a_aw_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_gnt & aw_down) != '0 |-> (aw_req & ~aw_down) == '0);

  c_aw_iso_before_older :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ((aw_gnt & aw_up) != '0) && (aw_older != '0));

  a_log_id_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (log_busy != '0) |-> !free_r[log_id]);


  // Lines between intake and B
  la_t lines_in_flight[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_in_flight.delete();
    end else begin
      if (b_wb) begin
        for (int unsigned pos = 0; pos < LINES; pos++) begin
          if (b_ctx.valid[pos]) begin
            int found[$];
            found = lines_in_flight.find_first_index(line) with (line == {b_ctx.la[LA_W-1:POS_W], POS_W'(pos)});
            if (found.size() != 0) begin
              lines_in_flight.delete(found[0]);
            end
          end
        end
      end
      for (int unsigned slc = 0; slc < NS; slc++) begin
        if (i_wr_valid[slc] && o_wr_ready[slc]) begin
          int found[$];
          found = lines_in_flight.find_first_index(line) with (line == i_wr[slc].la);
          a_line_unique :
          assert (found.size() == 0)
          else $error("hly_mem_wr: line %h already has a write in flight", i_wr[slc].la);
          lines_in_flight.push_back(i_wr[slc].la);
        end
      end
    end
  end
`endif

endmodule
