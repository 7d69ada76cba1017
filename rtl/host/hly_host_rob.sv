// ============================================================================
// hly_host_rob.sv : read reorder buffer and R channel
// ============================================================================

module hly_host_rob
  import hly_pkg::*;
  import hly_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read transactions, entered at acceptance
    output logic          o_txn_ok,
    output txn_idx_t      o_txn_idx,
    input  logic          i_accept,
    input  hly_host_txn_t i_txn,

    // Slot allocation by the split
    output logic     o_slot_ok,
    output slot_t    o_slot,
    input  logic     i_alloc_valid,
    input  txn_idx_t i_alloc_txn,
    input  logic     i_alloc_uncached,
    input  logic     i_alloc_first,
    input  logic     i_alloc_last,

    // Line and uncached responses
    input logic         i_rsp_valid,
    input hly_rsp_t     i_rsp,
    input logic         i_unc_rsp_valid,
    input hly_unc_rsp_t i_unc_rsp,

    // AXI R
    output logic                        o_rvalid,
    input  logic                        i_rready,
    output axi_id_t                     o_rid,
    output logic      [HOST_DATA_W-1:0] o_rdata,
    output axi_resp_t                   o_rresp,
    output logic                        o_rlast,

    // Finished reads
    output logic     o_done_valid,
    output win_idx_t o_done_win
);

  localparam int unsigned LINE_DEPTH = 3;
  localparam int unsigned LINE_CNT_W = $clog2(LINE_DEPTH + 1);
  localparam int unsigned IDS = 1 << HOST_ID_W;

  // ==========================================================================
  // Read transactions
  // ==========================================================================

  // Open read state
  logic       [HOST_TXNS-1:0] txn_vld_r;
  logic       [HOST_TXNS-1:0] txn_vld_nxt;
  axi_id_t    [HOST_TXNS-1:0] txn_id_r;
  axi_len_t   [HOST_TXNS-1:0] txn_len_r;
  axi_size_t  [HOST_TXNS-1:0] txn_size_r;
  axi_burst_t [HOST_TXNS-1:0] txn_burst_r;
  axi_resp_t  [HOST_TXNS-1:0] txn_err_r;
  logic       [HOST_TXNS-1:0] txn_hit_r;
  win_idx_t   [HOST_TXNS-1:0] txn_win_r;
  page_off_t  [HOST_TXNS-1:0] txn_addr_r;
  axi_len_t   [HOST_TXNS-1:0] txn_beat_r;

  // An entry waits for the older read of its ID until that read's last line
  // has left the slots, because lines reach R in the order they leave.
  logic       [HOST_TXNS-1:0] dep_vld_r;
  logic       [HOST_TXNS-1:0] dep_vld_nxt;
  txn_idx_t   [HOST_TXNS-1:0] dep_idx_r;
  logic       [      IDS-1:0] tail_vld_r;
  logic       [      IDS-1:0] tail_vld_nxt;
  txn_idx_t   [      IDS-1:0] tail_idx_r;

  // Refused reads without slots
  logic       [HOST_TXNS-1:0] refused_r;
  logic       [HOST_TXNS-1:0] refused_nxt;

  // Last slot per read
  slot_t      [HOST_TXNS-1:0] last_slot_r;
  logic       [HOST_TXNS-1:0] last_open_r;
  logic       [HOST_TXNS-1:0] last_open_nxt;

  always_comb begin
    o_txn_idx = '0;
    for (int txn = HOST_TXNS - 1; txn >= 0; txn--) begin
      if (!txn_vld_r[txn]) begin
        o_txn_idx = txn_idx_t'(txn);
      end
    end
  end

  assign o_txn_ok = !(&txn_vld_r);

  // ==========================================================================
  // Slots
  // ==========================================================================

  logic      [ROB_LINES-1:0] busy_r;
  logic      [ROB_LINES-1:0] busy_nxt;
  logic      [ROB_LINES-1:0] done_r;
  logic      [ROB_LINES-1:0] done_nxt;
  logic      [ROB_LINES-1:0] head_r;
  logic      [ROB_LINES-1:0] head_nxt;
  logic      [ROB_LINES-1:0] next_vld_r;
  logic      [ROB_LINES-1:0] next_vld_nxt;
  slot_t     [ROB_LINES-1:0] next_r;
  txn_idx_t  [ROB_LINES-1:0] owner_r;
  logic      [ROB_LINES-1:0] last_line_r;
  logic      [ROB_LINES-1:0] uncached_r;
  axi_resp_t [ROB_LINES-1:0] resp_r;

  // A head line can skip the register file, and a line that takes the head from the
  // one leaving is ready at once. A newly released read waits one cycle.
  logic      [ROB_LINES-1:0] ready_r;
  logic      [ROB_LINES-1:0] ready_nxt;

  // The split gets a spare slot picked ahead, so its request never changes tag
  logic                      spare_vld_r;
  slot_t                     spare_r;

  logic                      line_rsp;
  slot_t                     line_slot;
  logic                      piece_rsp;
  slot_t                     piece_slot;
  axi_resp_t                 line_resp;
  logic                      line_push_ready;
  logic                      unused_rsp;

  assign unused_rsp = ^{i_rsp.src, line_push_ready};

  logic unused_txn;
  assign unused_txn = ^{i_txn.addr[PA_W-1:PAGE_OFF_W], i_txn.uncached, i_txn.bypass,
                        i_txn.consume, i_txn.nt, i_txn.part, i_txn.iso, i_txn.page,
                        i_txn.first_off, i_txn.visits, i_txn.line_mask, i_txn.first_full,
                        i_txn.last_full, i_txn.mid_full, i_txn.first_beats, i_txn.mid_beats,
                        i_txn.last_beats, i_txn.unc_mark, i_txn.rtxn};

  assign line_rsp = i_rsp_valid && !i_rsp.tag[TAG_WRITE];
  assign line_slot = i_rsp.tag[SLOT_W-1:0];
  assign piece_rsp = i_unc_rsp_valid && !i_unc_rsp.write;
  assign piece_slot = i_unc_rsp.tag[SLOT_W-1:0];
  assign line_resp = i_rsp.err ? RESP_SLVERR : RESP_OKAY;

  assign o_slot_ok = spare_vld_r;
  assign o_slot = spare_r;

  // ==========================================================================
  // Data storage
  // ==========================================================================

  // Line and uncached responses can land in the same cycle and neither waits,
  // so each gets its own register file under the same slot numbers.
  logic  read;
  slot_t read_slot;
  slot_t read_addr_r;
  line_t line_rdata;
  line_t piece_rdata;

  hly_rf_1r1w #(
      .WIDTH   (LINE_W),
      .DEPTH   (ROB_LINES),
      .READ_LAT(1)
  ) u_line_rf (
      .i_clk  (i_clk),
      .i_re   (read && !uncached_r[read_slot]),
      .i_raddr(read_addr_r),
      .o_rdata(line_rdata),
      .i_we   (line_rsp),
      .i_waddr(line_slot),
      .i_wdata(i_rsp.data),
      .i_wmask('1)
  );

  hly_rf_1r1w #(
      .WIDTH   (LINE_W),
      .DEPTH   (ROB_LINES),
      .READ_LAT(1)
  ) u_piece_rf (
      .i_clk  (i_clk),
      .i_re   (read && uncached_r[read_slot]),
      .i_raddr(read_addr_r),
      .o_rdata(piece_rdata),
      .i_we   (piece_rsp),
      .i_waddr(piece_slot),
      .i_wdata(i_unc_rsp.data),
      .i_wmask('1)
  );

  // ==========================================================================
  // Line selection
  // ==========================================================================

  logic           [ ROB_LINES-1:0] cand_nxt;
  logic                            pick_vld_r;
  slot_t                           pick_r;
  slot_t                           pick_nxt;
  slot_t                           slot_ptr_nxt;
  logic           [ HOST_TXNS-1:0] refused_cand;
  logic                            space;
  logic           [LINE_CNT_W-1:0] line_count;
  logic                            prefer_refused_r;
  slot_t                           slot_ptr_r;
  txn_idx_t                        refused_ptr_r;
  txn_idx_t                        refused_pick;
  logic                            take_refused;
  logic                            bypass;
  logic                            bypass_line;
  logic                            leave;
  slot_t                           leave_slot;
  logic                            release_vld;
  txn_idx_t                        release_txn;
  logic                            release_vld_r;
  txn_idx_t                        release_txn_r;

  logic                            inflight_r;
  txn_idx_t                        inflight_txn_r;
  logic                            inflight_uncached_r;
  axi_resp_t                       inflight_resp_r;

  logic                            line_push;
  hly_host_line_t                  line_in;
  logic                            line_valid;
  hly_host_line_t                  line_head;
  logic                            line_pop;

  // Stored lines are picked a cycle ahead so the register file address comes from
  // flops. A response therefore reaches the pick a cycle later.
  always_comb begin
    for (int unsigned slot = 0; slot < ROB_LINES; slot++) begin
      cand_nxt[slot] = done_r[slot] && ready_r[slot] && !(read && (read_slot == slot_t'(slot)));
    end
  end

  assign slot_ptr_nxt = read ? read_slot + slot_t'(1) : slot_ptr_r;
  assign pick_nxt = slot_t'(rr_pick(cand_nxt, txn_idx_t'(slot_ptr_nxt)));

  assign refused_cand = refused_r & ~dep_vld_r;
  assign refused_pick = rr_pick(refused_cand, refused_ptr_r);
  assign read_slot = pick_r;
  assign space = ({1'b0, line_count} + (LINE_CNT_W + 1)'(inflight_r)) < (LINE_CNT_W + 1)'(LINE_DEPTH);

  // One line leaves per cycle
  assign take_refused = space && !inflight_r && (refused_cand != '0) && (!pick_vld_r || prefer_refused_r);

  // When it is the refused reads' turn, stored lines pause so the read pipe empties
  assign read = space && pick_vld_r && !take_refused && !(prefer_refused_r && (refused_cand != '0));
  assign bypass_line = line_rsp && ready_r[line_slot];
  assign bypass = space && !inflight_r && !read && !take_refused && (bypass_line || (piece_rsp && ready_r[piece_slot]));

  assign leave = read || bypass;
  always_comb begin
    if (read) begin
      leave_slot = read_slot;
    end else if (bypass_line) begin
      leave_slot = line_slot;
    end else begin
      leave_slot = piece_slot;
    end
  end

  // The last line of a read lets the next read of its ID go, one cycle later
  assign release_vld = take_refused || (leave && last_line_r[leave_slot]);
  assign release_txn = take_refused ? refused_pick : owner_r[leave_slot];

  always_comb begin
    line_push = inflight_r || take_refused || bypass;
    line_in   = '0;
    if (inflight_r) begin
      line_in.data = inflight_uncached_r ? piece_rdata : line_rdata;
      line_in.resp = inflight_resp_r;
      line_in.txn  = inflight_txn_r;
    end else if (take_refused) begin
      line_in.txn     = refused_pick;
      line_in.refused = 1'b1;
    end else if (bypass_line) begin
      line_in.data = i_rsp.data;
      line_in.resp = line_resp;
      line_in.txn  = owner_r[line_slot];
    end else begin
      line_in.data = i_unc_rsp.data;
      line_in.resp = i_unc_rsp.resp;
      line_in.txn  = owner_r[piece_slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r       <= 1'b0;
      prefer_refused_r <= 1'b0;
      slot_ptr_r       <= '0;
      refused_ptr_r    <= '0;
      pick_vld_r       <= 1'b0;
      pick_r           <= '0;
      release_vld_r    <= 1'b0;
      release_txn_r    <= '0;
    end else begin
      inflight_r <= read;
      if (read || take_refused) begin
        prefer_refused_r <= read;
      end
      slot_ptr_r    <= slot_ptr_nxt;
      pick_vld_r    <= (cand_nxt != '0);
      pick_r        <= pick_nxt;
      release_vld_r <= release_vld;
      release_txn_r <= release_txn;
      if (take_refused) begin
        refused_ptr_r <= refused_pick + txn_idx_t'(1);
      end
    end
  end

  // A copy of the pick drives the register file address to keep the macro pins off
  // the selection logic.
  always_ff @(posedge i_clk) begin
    read_addr_r <= pick_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      inflight_txn_r      <= owner_r[read_slot];
      inflight_uncached_r <= uncached_r[read_slot];
      inflight_resp_r     <= resp_r[read_slot];
    end
  end

  // Every line is stored, and a push into an empty queue is also shown at once. A
  // shown line that ends in the same cycle leaves its stored copy, dropped next cycle.
  logic           line_fifo_valid;
  hly_host_line_t line_fifo_head;
  logic           line_fifo_pop;
  logic           line_stored;
  logic           skip_r;

  hly_fifo #(
      .T     (hly_host_line_t),
      .DEPTH (LINE_DEPTH),
      .BYPASS(1'b0)
  ) u_line_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(line_push),
      .i_push_data (line_in),
      .o_push_ready(line_push_ready),
      .o_pop_valid (line_fifo_valid),
      .o_pop_data  (line_fifo_head),
      .i_pop_ready (line_fifo_pop),
      .o_count     (line_count)
  );

  assign line_stored   = line_fifo_valid && !skip_r;
  assign line_valid    = line_stored || line_push;
  assign line_head     = line_stored ? line_fifo_head : line_in;
  assign line_fifo_pop = skip_r || (line_pop && line_stored);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= 1'b0;
    end else begin
      skip_r <= line_pop && !line_stored;
    end
  end

  // ==========================================================================
  // Slot and transaction state
  // ==========================================================================

  logic  link;
  slot_t link_slot;
  slot_t spare_nxt;
  logic  spare_vld_nxt;
  logic  beat_fire;
  logic  beat_last;

  // Link behind previous line
  assign link_slot = last_slot_r[i_alloc_txn];
  assign link = i_alloc_valid && !i_alloc_first && last_open_r[i_alloc_txn] && !(leave && (leave_slot == link_slot));

  always_comb begin
    busy_nxt      = busy_r;
    done_nxt      = done_r;
    head_nxt      = head_r;
    next_vld_nxt  = next_vld_r;
    txn_vld_nxt   = txn_vld_r;
    dep_vld_nxt   = dep_vld_r;
    tail_vld_nxt  = tail_vld_r;
    refused_nxt   = refused_r;
    last_open_nxt = last_open_r;

    // Line responses
    if (line_rsp && !(bypass && bypass_line)) begin
      done_nxt[line_slot] = 1'b1;
    end
    if (piece_rsp && !(bypass && !bypass_line)) begin
      done_nxt[piece_slot] = 1'b1;
    end

    // Hand head to next line
    if (leave) begin
      busy_nxt[leave_slot] = 1'b0;
      done_nxt[leave_slot] = 1'b0;
      head_nxt[leave_slot] = 1'b0;
      if (next_vld_r[leave_slot]) begin
        head_nxt[next_r[leave_slot]] = 1'b1;
      end else begin
        last_open_nxt[owner_r[leave_slot]] = 1'b0;
      end
    end
    if (take_refused) begin
      refused_nxt[refused_pick] = 1'b0;
    end

    // Same-ID release
    if (release_vld_r) begin
      for (int unsigned txn = 0; txn < HOST_TXNS; txn++) begin
        if (dep_vld_r[txn] && (dep_idx_r[txn] == release_txn_r)) begin
          dep_vld_nxt[txn] = 1'b0;
        end
      end
      if (tail_idx_r[txn_id_r[release_txn_r]] == release_txn_r) begin
        tail_vld_nxt[txn_id_r[release_txn_r]] = 1'b0;
      end
    end

    // Acceptance comes first because the split can take a read in its accept cycle.
    if (i_accept) begin
      txn_vld_nxt[o_txn_idx]   = 1'b1;
      refused_nxt[o_txn_idx]   = (i_txn.err != RESP_OKAY);
      last_open_nxt[o_txn_idx] = 1'b0;
      dep_vld_nxt[o_txn_idx]   = tail_vld_r[i_txn.id] && !(release_vld_r && (tail_idx_r[i_txn.id] == release_txn_r));
      tail_vld_nxt[i_txn.id]   = 1'b1;
    end

    // Allocation by the split
    if (i_alloc_valid) begin
      busy_nxt[o_slot]           = 1'b1;
      done_nxt[o_slot]           = 1'b0;
      head_nxt[o_slot]           = !link;
      next_vld_nxt[o_slot]       = 1'b0;
      last_open_nxt[i_alloc_txn] = 1'b1;
      if (link) begin
        next_vld_nxt[link_slot] = 1'b1;
      end
    end

    // Last beat frees the transaction
    if (beat_fire && beat_last) begin
      txn_vld_nxt[line_head.txn] = 1'b0;
    end

  end

  always_comb begin
    for (int unsigned slot = 0; slot < ROB_LINES; slot++) begin
      ready_nxt[slot] = ((head_r[slot] && !(leave && (leave_slot == slot_t'(slot)))) ||
                         (leave && next_vld_r[leave_slot] && (next_r[leave_slot] == slot_t'(slot)))) &&
                        !dep_vld_r[owner_r[slot]] && !(i_alloc_valid && (o_slot == slot_t'(slot)));
    end
  end

  always_comb begin
    spare_vld_nxt = spare_vld_r && !i_alloc_valid;
    spare_nxt     = spare_r;
    if (!spare_vld_nxt) begin
      for (int slot = ROB_LINES - 1; slot >= 0; slot--) begin
        if (!busy_nxt[slot]) begin
          spare_vld_nxt = 1'b1;
          spare_nxt     = slot_t'(slot);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      done_r      <= '0;
      head_r      <= '0;
      next_vld_r  <= '0;
      ready_r     <= '0;
      spare_vld_r <= 1'b0;
      spare_r     <= '0;
      txn_vld_r   <= '0;
      dep_vld_r   <= '0;
      tail_vld_r  <= '0;
      refused_r   <= '0;
      last_open_r <= '0;
    end else begin
      busy_r      <= busy_nxt;
      done_r      <= done_nxt;
      head_r      <= head_nxt;
      next_vld_r  <= next_vld_nxt;
      spare_vld_r <= spare_vld_nxt;
      spare_r     <= spare_nxt;
      txn_vld_r   <= txn_vld_nxt;
      dep_vld_r   <= dep_vld_nxt;
      tail_vld_r  <= tail_vld_nxt;
      refused_r   <= refused_nxt;
      last_open_r <= last_open_nxt;
      ready_r     <= ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      owner_r[o_slot]          <= i_alloc_txn;
      uncached_r[o_slot]       <= i_alloc_uncached;
      last_line_r[o_slot]      <= i_alloc_last;
      last_slot_r[i_alloc_txn] <= o_slot;
    end
    if (link) begin
      next_r[link_slot] <= o_slot;
    end
    if (line_rsp) begin
      resp_r[line_slot] <= line_resp;
    end
    if (piece_rsp) begin
      resp_r[piece_slot] <= i_unc_rsp.resp;
    end
    if (i_accept) begin
      txn_id_r[o_txn_idx]    <= i_txn.id;
      txn_len_r[o_txn_idx]   <= i_txn.len;
      txn_size_r[o_txn_idx]  <= i_txn.size;
      txn_burst_r[o_txn_idx] <= i_txn.burst;
      txn_err_r[o_txn_idx]   <= i_txn.err;
      txn_hit_r[o_txn_idx]   <= i_txn.hit;
      txn_win_r[o_txn_idx]   <= i_txn.win;
      dep_idx_r[o_txn_idx]   <= tail_idx_r[i_txn.id];
      tail_idx_r[i_txn.id]   <= o_txn_idx;
    end
  end

  // ==========================================================================
  // R beats
  // ==========================================================================

  // The beat position lives in the transaction entry, so a read picks up where
  // it stopped when its next line comes after lines of other IDs.
  txn_idx_t   txn;
  page_off_t  addr;
  page_off_t  addr_next;
  axi_len_t   beat;
  axi_len_t   len;
  axi_size_t  size;
  axi_burst_t burst;
  logic       line_end;

  logic       rvalid_r;
  logic       rhit_r;
  win_idx_t   rwin_r;

  assign txn = line_head.txn;
  assign addr = txn_addr_r[txn];
  assign beat = txn_beat_r[txn];
  assign len = txn_len_r[txn];
  assign size = txn_size_r[txn];
  assign burst = txn_burst_r[txn];
  assign beat_last = (beat == len);
  assign addr_next = next_beat_addr(addr, size, burst, len);
  assign line_end  = (burst == BURST_FIXED) || beat_last ||
                     (addr_next[PAGE_OFF_W-1:LINE_OFF_W] != addr[PAGE_OFF_W-1:LINE_OFF_W]);

  assign beat_fire = line_valid && (!rvalid_r || i_rready);
  assign line_pop = beat_fire && (line_head.refused ? beat_last : line_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else begin
      rvalid_r <= beat_fire || (rvalid_r && !i_rready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      txn_addr_r[o_txn_idx] <= i_txn.addr[PAGE_OFF_W-1:0];
      txn_beat_r[o_txn_idx] <= '0;
    end
    if (beat_fire) begin
      txn_addr_r[txn] <= addr_next;
      txn_beat_r[txn] <= beat + 8'd1;
      o_rid           <= txn_id_r[txn];
      o_rdata         <= addr[LINE_OFF_W-1] ? line_head.data[LINE_W-1:HOST_DATA_W] : line_head.data[HOST_DATA_W-1:0];
      o_rresp         <= line_head.refused ? txn_err_r[txn] : line_head.resp;
      o_rlast         <= beat_last;
      rhit_r          <= txn_hit_r[txn];
      rwin_r          <= txn_win_r[txn];
    end
  end

  assign o_rvalid     = rvalid_r;
  assign o_done_valid = rvalid_r && i_rready && o_rlast && rhit_r;
  assign o_done_win   = rwin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready ##1 $past(i_rst_n) |->
      o_rvalid && $stable({o_rid, o_rdata, o_rresp, o_rlast}));

  a_line_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      line_rsp |-> busy_r[line_slot] && !done_r[line_slot] && !uncached_r[line_slot]);

  a_piece_rsp_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_rsp |-> busy_r[piece_slot] && !done_r[piece_slot] && uncached_r[piece_slot]);

  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_r & ~busy_r) == '0);

  a_rsp_slots_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_rsp && piece_rsp |-> line_slot != piece_slot);

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> spare_vld_r && !busy_r[o_slot]);

  a_alloc_open_txn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (txn_vld_r[i_alloc_txn] && !refused_r[i_alloc_txn]) ||
                        (i_accept && (o_txn_idx == i_alloc_txn)));

  a_accept_free_txn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> !txn_vld_r[o_txn_idx]);

  a_line_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_push |-> line_count < LINE_CNT_W'(LINE_DEPTH));

  // Served in this cycle or the next
  a_refused_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (refused_cand != '0) && prefer_refused_r && space && !take_refused ##1 $past(i_rst_n) |->
      take_refused);

  a_skip_drops_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r |-> line_count == LINE_CNT_W'(1));

  a_line_owner_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_valid |-> txn_vld_r[txn]);

  logic [ROB_LINES-1:0] slot_cand;

  always_comb begin
    for (int unsigned slot = 0; slot < ROB_LINES; slot++) begin
      slot_cand[slot] = done_r[slot] && head_r[slot] && !dep_vld_r[owner_r[slot]];
    end
  end

  a_read_addr_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> read_addr_r == pick_r);

  a_pick_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_vld_r |-> slot_cand[pick_r]);

  a_leave_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leave |-> busy_r[leave_slot] && head_r[leave_slot] && !dep_vld_r[owner_r[leave_slot]]);
`endif

endmodule
