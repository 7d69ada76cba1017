// ============================================================================
// hly_mem_rd.sv : memory port read issue and return
// ============================================================================

module hly_mem_rd
  import hly_pkg::*;
  import hly_mem_pkg::*;
#(
    parameter int unsigned PORT_ID   = 0,
    parameter int unsigned NS        = 4,
    parameter int unsigned UNC_DEPTH = 16
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input hly_mem_cfg_t i_cfg,

    // Slice reads and fills
    input  logic        [NS-1:0] i_rd_valid,
    input  hly_mem_rd_t [NS-1:0] i_rd,
    output logic        [NS-1:0] o_rd_ready,
    output logic        [NS-1:0] o_fill_valid,
    output hly_fill_t   [NS-1:0] o_fill,

    // Cleared uncached read pieces
    input  logic         [UNC_STREAMS-1:0] i_unc_valid,
    input  hly_unc_req_t [UNC_STREAMS-1:0] i_unc,
    output logic         [UNC_STREAMS-1:0] o_unc_take,
    output logic         [UNC_STREAMS-1:0] o_unc_busy,
    output logic         [UNC_STREAMS-1:0] o_unc_rsp_valid,
    output hly_unc_rsp_t [UNC_STREAMS-1:0] o_unc_rsp,

    // Regulation
    input  part_vec_t i_rd_low,
    output part_vec_t o_rd_charge,

    // AXI4 read channels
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

  localparam int unsigned SL_W = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned SRCS = NS + UNC_STREAMS;
  localparam int unsigned ARB_W = $clog2(SRCS);
  localparam int unsigned DCNT_W = $clog2(UNC_DEPTH + 1);
  localparam int unsigned STRM_W = $clog2(UNC_STREAMS);

  typedef logic [SL_W-1:0] slice_idx_t;
  typedef logic [MEM_FILL_IDS-1:0] id_vec_t;

  // Read piece awaiting beats
  typedef struct packed {
    pa_t       addr;
    axi_size_t size;
    unc_len_t  len;
    tag_t      tag;
  } unc_desc_t;

  // ==========================================================================
  // Fill IDs and reads
  // ==========================================================================

  id_vec_t                  free_r;
  id_vec_t                  free_nxt;
  logic    [INFLIGHT_W-1:0] inflight_r;
  logic    [INFLIGHT_W-1:0] inflight_nxt;
  logic    [ FILL_ID_W-1:0] alloc_id;
  id_vec_t                  alloc_vec;
  id_vec_t                  release_vec;
  logic                     issue;
  logic                     issue_fill;
  logic                     retire;

  always_comb begin
    alloc_id = '0;
    for (int idx = MEM_FILL_IDS - 1; idx >= 0; idx--) begin
      if (free_r[idx]) begin
        alloc_id = FILL_ID_W'(idx);
      end
    end
  end

  // Fill context by ID
  slice_idx_t                                  ctx_slice_r     [MEM_FILL_IDS];
  logic          [     MSHR_W-1:0]             ctx_mshr_r      [MEM_FILL_IDS];
  la_t                                         ctx_la_r        [MEM_FILL_IDS];

  // ==========================================================================
  // AR arbitration
  // ==========================================================================

  logic          [       SRCS-1:0]             arb_req;
  logic          [       SRCS-1:0]             arb_iso;
  logic          [       SRCS-1:0]             arb_low;
  logic          [       SRCS-1:0]             arb_gnt;
  logic          [      ARB_W-1:0]             arb_idx;
  logic                                        ar_push_ready;
  hly_mem_addr_t                               ar_entry;
  hly_mem_addr_t                               ar_head;
  logic          [UNC_STREAMS-1:0]             desc_push_ready;
  logic          [UNC_STREAMS-1:0]             desc_valid;
  unc_desc_t     [UNC_STREAMS-1:0]             desc_head;
  logic          [UNC_STREAMS-1:0]             desc_pop;
  logic          [UNC_STREAMS-1:0]             desc_push;
  logic          [       SL_W-1:0]             gnt_slice;
  logic          [UNC_STREAMS-1:0][DCNT_W-1:0] desc_count;
  logic          [UNC_STREAMS-1:0]             desc_room;
  logic          [UNC_STREAMS-1:0]             desc_push_r;

  assign arb_req = {i_unc_valid & desc_room, i_rd_valid};

  // Request classes
  always_comb begin
    for (int unsigned slc = 0; slc < NS; slc++) begin
      arb_iso[slc] = i_rd[slc].iso;
      arb_low[slc] = i_rd_low[i_rd[slc].part];
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      arb_iso[NS+stream] = i_unc[stream].iso;
      arb_low[NS+stream] = i_rd_low[i_unc[stream].part];
    end
  end

  hly_arb #(
      .N(SRCS)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (arb_req),
      .i_iso      (arb_iso),
      .i_low      (arb_low),
      .i_age_limit(i_cfg.age_limit),
      .i_take     (issue),
      .o_gnt      (arb_gnt),
      .o_gnt_idx  (arb_idx)
  );

  assign issue      = (|arb_req) && ar_push_ready && (inflight_r < INFLIGHT_W'(MEM_FILL_IDS));
  assign issue_fill = issue && (|arb_gnt[NS-1:0]);
  // With one slice the index is the constant 0, because an uncached grant would
  // otherwise select past the end of i_rd.
  assign gnt_slice  = (NS > 1) ? SL_W'(arb_idx) : '0;
  assign o_rd_ready = issue ? arb_gnt[NS-1:0] : '0;
  assign o_unc_take = issue ? arb_gnt[SRCS-1:NS] : '0;
  assign desc_push  = o_unc_take;
  assign alloc_vec  = issue_fill ? (id_vec_t'(1) << alloc_id) : '0;

  always_comb begin
    ar_entry      = '0;
    ar_entry.size = SIZE_LINE;
    if (int'(arb_idx) < NS) begin
      ar_entry.id     = mem_id_t'(alloc_id);
      ar_entry.addr   = {i_rd[gnt_slice].la, {LINE_OFF_W{1'b0}}};
      ar_entry.charge = part_bit(i_rd[gnt_slice].part);
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      if (arb_gnt[NS+stream]) begin
        ar_entry.id     = unc_id(stream);
        ar_entry.addr   = i_unc[stream].addr;
        ar_entry.len    = AXI_LEN_W'(i_unc[stream].len);
        ar_entry.size   = i_unc[stream].size;
        ar_entry.charge = part_bit(i_unc[stream].part);
      end
    end
  end

  hly_fifo #(
      .T     (hly_mem_addr_t),
      .DEPTH (2),
      .BYPASS(1'b0)
  ) u_ar_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .i_push_data (ar_entry),
      .o_push_ready(ar_push_ready),
      .o_pop_valid (o_arvalid),
      .o_pop_data  (ar_head),
      .i_pop_ready (i_arready),
      .o_count     ()
  );

  assign o_arid    = ar_head.id;
  assign o_araddr  = ar_head.addr;
  assign o_arlen   = ar_head.len;
  assign o_arsize  = ar_head.size;
  assign o_arburst = BURST_INCR;

  // One line a read, at AR
  assign o_rd_charge = (o_arvalid && i_arready) ? ar_head.charge : '0;

  always_ff @(posedge i_clk) begin
    if (issue_fill) begin
      ctx_slice_r[alloc_id] <= gnt_slice;
      ctx_mshr_r[alloc_id]  <= i_rd[gnt_slice].id;
      ctx_la_r[alloc_id]    <= i_rd[gnt_slice].la;
    end
  end

  // ==========================================================================
  // R capture
  // ==========================================================================

  logic                      r_valid_r;
  logic      [ MEM_ID_W-1:0] r_id_r;
  line_t                     r_data_r;
  axi_resp_t                 r_resp_r;
  logic                      r_last_r;
  logic                      r_fill;
  logic                      r_unc;
  logic      [FILL_ID_W-1:0] r_fill_id;
  logic      [   STRM_W-1:0] r_stream;

  // R always taken
  logic                      rready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r <= 1'b0;
    end else begin
      rready_r <= 1'b1;
    end
  end

  assign o_rready = rready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid && rready_r) begin
      r_id_r   <= i_rid;
      r_data_r <= i_rdata;
      r_resp_r <= i_rresp;
      r_last_r <= i_rlast;
    end
  end

  assign r_fill    = r_valid_r && (int'(r_id_r) < MEM_FILL_IDS);
  assign r_unc     = r_valid_r && (int'(r_id_r) >= MEM_FILL_IDS);
  assign r_fill_id = r_id_r[FILL_ID_W-1:0];
  assign r_stream  = STRM_W'(r_id_r - mem_id_t'(MEM_FILL_IDS));

  // ==========================================================================
  // Fill return
  // ==========================================================================

  for (genvar slc = 0; slc < NS; slc++) begin : g_fill
    assign o_fill_valid[slc] = r_fill && (ctx_slice_r[r_fill_id] == slice_idx_t'(slc));
    assign o_fill[slc].id    = ctx_mshr_r[r_fill_id];
    assign o_fill[slc].data  = r_data_r;
    assign o_fill[slc].err   = r_resp_r[1];
  end

  assign release_vec = r_fill ? (id_vec_t'(1) << r_fill_id) : '0;
  assign free_nxt    = (free_r & ~alloc_vec) | release_vec;
  assign retire      = r_fill || (r_unc && r_last_r);

  always_comb begin
    inflight_nxt = inflight_r;
    if (issue && !retire) begin
      inflight_nxt = inflight_r + INFLIGHT_W'(1);
    end else if (!issue && retire) begin
      inflight_nxt = inflight_r - INFLIGHT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '1;
      inflight_r <= '0;
    end else begin
      free_r     <= free_nxt;
      inflight_r <= inflight_nxt;
    end
  end

  // ==========================================================================
  // Uncached read pieces
  // ==========================================================================

  beat_t     [UNC_STREAMS-1:0] beat_r;
  beat_t     [UNC_STREAMS-1:0] beat_nxt;
  line_t     [UNC_STREAMS-1:0] gather_r;
  axi_resp_t [UNC_STREAMS-1:0] resp_r;
  axi_resp_t [UNC_STREAMS-1:0] resp_nxt;
  logic      [UNC_STREAMS-1:0] done_r;
  tag_t      [UNC_STREAMS-1:0] done_tag_r;
  axi_resp_t [UNC_STREAMS-1:0] done_resp_r;

  for (genvar stream = 0; stream < UNC_STREAMS; stream++) begin : g_unc
    unc_desc_t desc_in;
    unc_desc_t desc_in_r;
    logic      beat_here;
    logic      head_load;
    logic      next_valid;
    unc_desc_t next_head;
    mask_t     lanes_r;
    mask_t     lanes_nxt;
    logic      unused_next;

    assign desc_in.addr = i_unc[stream].addr;
    assign desc_in.size = i_unc[stream].size;
    assign desc_in.len  = i_unc[stream].len;
    assign desc_in.tag  = i_unc[stream].tag;

    // A taken piece enters its queue a cycle later to keep the arbitration off the
    // lanes register. Its first beat comes at least two cycles after the AR.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        desc_push_r[stream] <= 1'b0;
      end else begin
        desc_push_r[stream] <= desc_push[stream];
      end
    end

    always_ff @(posedge i_clk) begin
      if (desc_push[stream]) begin
        desc_in_r <= desc_in;
      end
    end

    assign desc_room[stream] = desc_push_ready[stream] &&
        !(desc_push_r[stream] && (desc_count[stream] == DCNT_W'(UNC_DEPTH - 1)));

    // Head and next lanes registered
    hly_fifo_reg #(
        .T    (unc_desc_t),
        .DEPTH(UNC_DEPTH)
    ) u_desc_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(desc_push_r[stream]),
        .i_push_data (desc_in_r),
        .o_push_ready(desc_push_ready[stream]),
        .o_pop_valid (desc_valid[stream]),
        .o_pop_data  (desc_head[stream]),
        .i_pop_ready (desc_pop[stream]),
        .o_next_valid(next_valid),
        .o_next_data (next_head),
        .o_count     (desc_count[stream])
    );

    assign o_unc_busy[stream] = (desc_count[stream] != '0) || desc_push_r[stream];
    assign beat_here = r_unc && (r_stream == STRM_W'(stream));
    assign desc_pop[stream] = beat_here && r_last_r;
    assign head_load = !desc_valid[stream] || desc_pop[stream];
    assign unused_next = ^{next_head.addr[PA_W-1:6], next_head.len, next_head.tag};

    always_comb begin
      lanes_nxt = lanes_r;
      if (head_load && next_valid) begin
        lanes_nxt = beat_lanes(next_head.addr[LINE_OFF_W-1:0], next_head.size, '0);
      end else if (beat_here) begin
        lanes_nxt =
            beat_lanes(desc_head[stream].addr[LINE_OFF_W-1:0], desc_head[stream].size, beat_r[stream] + beat_t'(1));
      end
    end

    always_ff @(posedge i_clk) begin
      lanes_r <= lanes_nxt;
    end

    always_comb begin
      beat_nxt[stream] = beat_r[stream];
      resp_nxt[stream] = resp_r[stream];
      if (beat_here) begin
        beat_nxt[stream] = r_last_r ? '0 : beat_r[stream] + beat_t'(1);
        resp_nxt[stream] = (beat_r[stream] == '0) ? r_resp_r : worst_resp(resp_r[stream], r_resp_r);
      end
    end

    // Gather beat lanes into line
    always_ff @(posedge i_clk) begin
      if (beat_here) begin
        for (int unsigned byte_idx = 0; byte_idx < MASK_W; byte_idx++) begin
          if (lanes_r[byte_idx]) begin
            gather_r[stream][byte_idx*8+:8] <= r_data_r[byte_idx*8+:8];
          end
        end
      end
      if (desc_pop[stream]) begin
        done_tag_r[stream]  <= desc_head[stream].tag;
        done_resp_r[stream] <= resp_nxt[stream];
      end
      resp_r[stream] <= resp_nxt[stream];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_r[stream] <= '0;
        done_r[stream] <= 1'b0;
      end else begin
        beat_r[stream] <= beat_nxt[stream];
        done_r[stream] <= desc_pop[stream];
      end
    end

    // Line register valid one cycle
    assign o_unc_rsp_valid[stream] = done_r[stream];
    assign o_unc_rsp[stream].write = 1'b0;
    assign o_unc_rsp[stream].tag   = done_tag_r[stream];
    assign o_unc_rsp[stream].data  = gather_r[stream];
    assign o_unc_rsp[stream].resp  = done_resp_r[stream];

`ifndef SYNTHESIS
    a_beat_has_piece :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_here |-> desc_valid[stream]);

    a_lanes_match_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_here |-> lanes_r == beat_lanes(
        desc_head[stream].addr[LINE_OFF_W-1:0], desc_head[stream].size, beat_r[stream]
    ));

    a_last_matches_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        beat_here |-> r_last_r == (beat_r[stream] == beat_t'(desc_head[stream].len)));
`endif
  end

  // ==========================================================================
  // Errors
  // ==========================================================================

  logic                       err_valid_r;
  hly_err_t                   err_r;
  logic                       fill_err;
  logic     [UNC_STREAMS-1:0] unc_err;

  assign fill_err = r_fill && r_resp_r[1];

  always_comb begin
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      unc_err[stream] = desc_pop[stream] && resp_nxt[stream][1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= fill_err || (|unc_err);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_err) begin
      err_r.cause <= ERR_MEM_RD;
      err_r.src   <= ERR_SRC_W'(ERR_SRC_SLICE + PORT_ID * NS) + ERR_SRC_W'(ctx_slice_r[r_fill_id]);
      err_r.addr  <= {ctx_la_r[r_fill_id], {LINE_OFF_W{1'b0}}};
    end
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      if (unc_err[stream]) begin
        err_r.cause <= ERR_MEM_RD;
        err_r.src   <= ERR_SRC_W'(PORT_ID * UNC_STREAMS + stream);
        err_r.addr  <= desc_head[stream].addr;
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [INFLIGHT_W:0] busy_fills;
  logic [INFLIGHT_W:0] busy_pieces;

  always_comb begin
    busy_fills = '0;
    for (int unsigned idx = 0; idx < MEM_FILL_IDS; idx++) begin
      busy_fills += (INFLIGHT_W + 1)'(!free_r[idx]);
    end
    busy_pieces = '0;
    for (int unsigned stream = 0; stream < UNC_STREAMS; stream++) begin
      busy_pieces += (INFLIGHT_W + 1)'(desc_count[stream]);
      busy_pieces += (INFLIGHT_W + 1)'(desc_push_r[stream]);
    end
  end

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready ##1 $past(i_rst_n) |-> o_arvalid && $stable(ar_head));

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= INFLIGHT_W'(MEM_FILL_IDS));

  // One fill ID or descriptor
  a_free_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_fills + busy_pieces == (INFLIGHT_W + 1)'(inflight_r));

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_fill |-> free_r[alloc_id]);

  a_fill_id_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fill |-> !free_r[r_fill_id]);

  a_fill_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fill |-> r_last_r);

  a_unc_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_unc |-> int'(r_id_r) < MEM_FILL_IDS + UNC_STREAMS);

  a_fill_slice_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fill |-> int'(ctx_slice_r[r_fill_id]) < NS);

  a_one_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({fill_err, unc_err}));

  // Isochronous reads first, over-budget reads last
  logic [SRCS-1:0] ar_taken;
  logic [SRCS-1:0] ar_older;
  logic [SRCS-1:0] ar_older_low;
  logic [SRCS-1:0] ar_up;
  logic [SRCS-1:0] ar_down;
  int unsigned     ar_wait   [SRCS];

  assign ar_taken = issue ? arb_gnt : '0;

  always_ff @(posedge i_clk) begin
    for (int unsigned idx = 0; idx < SRCS; idx++) begin
      if (!i_rst_n || !arb_req[idx] || ar_taken[idx]) begin
        ar_wait[idx] <= 0;
      end else begin
        ar_wait[idx] <= ar_wait[idx] + 1;
      end
    end
  end

  assign ar_up   = arb_iso & ~arb_low;
  assign ar_down = arb_low & ~u_ar_arb.aged_r;

  always_comb begin
    for (int unsigned idx = 0; idx < SRCS; idx++) begin
      ar_older[idx]     = arb_req[idx] && !ar_up[idx] && (ar_wait[idx] > ar_wait[arb_idx]);
      ar_older_low[idx] = arb_req[idx] && ar_down[idx] && (ar_wait[idx] > ar_wait[arb_idx]);
    end
  end

  // Arbiter classes from the line reads and the stream heads
  for (genvar slc = 0; slc < NS; slc++) begin : g_rd_class
    a_rd_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arb_req[slc] |-> (u_ar_arb.i_iso[slc] == i_rd[slc].iso) &&
        (u_ar_arb.i_low[slc] == i_rd_low[i_rd[slc].part]));
  end

  for (genvar stream = 0; stream < UNC_STREAMS; stream++) begin : g_unc_class
    a_unc_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        arb_req[NS+stream] |-> (u_ar_arb.i_iso[NS+stream] == i_unc[stream].iso) &&
        (u_ar_arb.i_low[NS+stream] == i_rd_low[i_unc[stream].part]));
  end

  a_ar_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (arb_gnt & ar_down) != '0 |-> (arb_req & ~ar_down) == '0);

  c_ar_iso_before_older :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ((arb_gnt & ar_up) != '0) && (ar_older != '0));

  c_ar_normal_before_older_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && ((arb_gnt & ~ar_down) != '0) && (ar_older_low != '0));

  for (genvar slc = 0; slc < NS; slc++) begin : g_rd_check
    a_rd_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[slc] && !o_rd_ready[slc] ##1 $past(i_rst_n) |->
        i_rd_valid[slc] && $stable(i_rd[slc]));
  end

`endif

endmodule
