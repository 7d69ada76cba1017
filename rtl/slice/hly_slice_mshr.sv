// ============================================================================
// hly_slice_mshr.sv : miss status registers, fill buffer, line reads
// ============================================================================

module hly_slice_mshr
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned HOLD_LIMIT = HOLD_CAP
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  age_t                    i_age_limit,
    input  logic        [PARTS-1:0] i_rd_hold,
    input  logic        [PARTS-1:0] i_rd_low,
    output logic        [PARTS-1:0] o_at_cap,
    input  mshr_cmd_t               i_cmd,
    input  mshr_vec_t               i_busy,
    input  mshr_vec_t               i_blocked,
    output mshr_vec_t               o_valid,
    output la_t                     o_la             [MSHRS],
    output mshr_vec_t               o_locked,
    output way_t                    o_lock_way       [MSHRS],
    output mshr_vec_t               o_serve_fill,
    output mshr_vec_t               o_fill_err,
    output mshr_vec_t               o_install,
    output mshr_vec_t               o_prim_valid,
    output mshr_vec_t               o_ovl,
    output pend_id_t                o_ovl_id         [MSHRS],
    output logic                    o_ovl_free,
    output pend_id_t                o_ovl_free_id,
    output req_hdr_t                o_prim           [MSHRS],
    output mshr_id_t                o_free_gen_id,
    output mshr_id_t                o_free_host_id,
    output logic        [ MSHR_W:0] o_free_gen_count,
    output logic        [ MSHR_W:0] o_free_host_count,
    output logic                    o_fill_cand,
    output mshr_id_t                o_fill_id,
    input  logic                    i_fill_take,
    output logic                    o_replay_cand,
    output mshr_id_t                o_replay_id,
    output pend_id_t                o_replay_pend,
    input  logic                    i_replay_take,
    input  logic                    i_fb_rd,
    input  mshr_id_t                i_fb_rd_id,
    output line_t                   o_fb_data,
    output logic                    o_mem_rd_valid,
    output hly_mem_rd_t             o_mem_rd,
    input  logic                    i_mem_rd_ready,
    input  logic                    i_fill_valid,
    input  hly_fill_t               i_fill
);

  typedef enum logic [1:0] {
    MS_SEND   = 2'd0,
    MS_WAIT   = 2'd1,
    MS_FILLED = 2'd2,
    MS_REPLAY = 2'd3
  } mshr_state_e;

  typedef logic [MSHR_W:0] cap_count_t;
  typedef logic [$clog2(PEND_ENTRIES + 1)-1:0] park_count_t;

  mshr_vec_t               valid_r;
  mshr_vec_t               valid_nxt;
  mshr_state_e             state_r         [       MSHRS];
  mshr_state_e             state_nxt       [       MSHRS];
  la_t                     la_r            [       MSHRS];
  mshr_vec_t               prim_valid_r;
  mshr_vec_t               prim_valid_nxt;
  req_hdr_t                prim_r          [       MSHRS];
  mshr_vec_t               install_r;
  mshr_vec_t               install_nxt;
  mshr_vec_t               fill_err_r;
  mshr_vec_t               fill_err_nxt;
  mshr_vec_t               serve_fill_r;
  mshr_vec_t               serve_fill_nxt;
  mshr_vec_t               locked_r;
  mshr_vec_t               locked_nxt;
  way_t                    lock_way_r      [       MSHRS];
  mshr_vec_t               ovl_r;
  mshr_vec_t               ovl_nxt;
  pend_id_t                ovl_id_r        [       MSHRS];
  mshr_vec_t               listed_r;
  mshr_vec_t               listed_nxt;
  pend_id_t                head_r          [       MSHRS];
  pend_id_t                head_nxt        [       MSHRS];
  pend_id_t                tail_r          [       MSHRS];
  pend_id_t                tail_nxt        [       MSHRS];
  pend_id_t                next_r          [PEND_ENTRIES];

  mshr_vec_t               iso;
  mshr_vec_t               low;
  mshr_vec_t               send_req;
  mshr_vec_t               fill_req;
  mshr_vec_t               replay_req;
  mshr_vec_t               send_gnt;
  mshr_vec_t               fill_gnt;
  mshr_vec_t               replay_gnt;
  mshr_id_t                send_id;
  logic                    send_load;
  logic                    rd_valid_r;
  hly_mem_rd_t             rd_r;

  pend_vec_t               parked_r;
  pend_vec_t               parked_nxt;
  mshr_id_t                owner_r         [PEND_ENTRIES];
  pend_vec_t               park_stash_r;
  part_t                   park_part_r     [PEND_ENTRIES];
  park_count_t             exempt_count_r  [       MSHRS];
  park_count_t             exempt_count_nxt[       MSHRS];
  park_count_t             rearm_count;
  logic                    park_exempt;
  logic                    head_exempt;
  mshr_vec_t               exempt;
  mshr_vec_t               held;
  mshr_vec_t               capped;
  cap_count_t  [PARTS-1:0] cap_count;
  logic        [PARTS-1:0] at_cap_r;

  // ==========================================================================
  // Free entries per pool
  // ==========================================================================

  always_comb begin
    o_free_gen_id     = '0;
    o_free_host_id    = mshr_id_t'(GEN_MSHRS);
    o_free_gen_count  = '0;
    o_free_host_count = '0;
    for (int idx = GEN_MSHRS - 1; idx >= 0; idx--) begin
      if (!valid_r[idx]) begin
        o_free_gen_id = mshr_id_t'(idx);
      end
    end
    for (int idx = MSHRS - 1; idx >= int'(GEN_MSHRS); idx--) begin
      if (!valid_r[idx]) begin
        o_free_host_id = mshr_id_t'(idx);
      end
    end
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      if (idx < GEN_MSHRS) begin
        o_free_gen_count += (MSHR_W + 1)'(!valid_r[idx]);
      end else begin
        o_free_host_count += (MSHR_W + 1)'(!valid_r[idx]);
      end
    end
  end

  // ==========================================================================
  // Candidates
  // ==========================================================================

  // An entry whose set is interlocked or held leaves the request vectors, so
  // the round-robin pointer passes it and the others are offered.
  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      iso[idx] = prim_r[idx].iso;
      low[idx] = i_rd_low[prim_r[idx].part];
      send_req[idx] = valid_r[idx] && (state_r[idx] == MS_SEND) && !held[idx];
      fill_req[idx] = valid_r[idx] && (state_r[idx] == MS_FILLED) && !i_busy[idx] &&
          !i_blocked[idx];
      replay_req[idx] = valid_r[idx] && (state_r[idx] == MS_REPLAY) && listed_r[idx] &&
          !i_busy[idx] && !i_blocked[idx];
    end
  end

  hly_arb #(
      .N(MSHRS)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (fill_req),
      .i_iso      (iso),
      .i_low      ('0),
      .i_age_limit(i_age_limit),
      .i_take     (i_fill_take),
      .o_gnt      (fill_gnt),
      .o_gnt_idx  (o_fill_id)
  );

  hly_arb #(
      .N(MSHRS)
  ) u_replay_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (replay_req),
      .i_iso      (iso),
      .i_low      ('0),
      .i_age_limit(i_age_limit),
      .i_take     (i_replay_take),
      .o_gnt      (replay_gnt),
      .o_gnt_idx  (o_replay_id)
  );

  assign o_fill_cand   = (fill_gnt != '0);
  assign o_replay_cand = (replay_gnt != '0);
  assign o_replay_pend = head_r[o_replay_id];

  // ==========================================================================
  // Read holds
  // ==========================================================================

  // An MSHR is exempt from its partition's hold while its primary or any
  // request parked on it is a stash request or belongs to another partition
  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      exempt[idx] = (exempt_count_r[idx] != '0) || is_stash_src(prim_r[idx].src);
      held[idx]   = i_rd_hold[prim_r[idx].part] && !exempt[idx];
    end
  end

  // Exempting requests parked per MSHR. A re-arm keeps the rest of the list
  // parked under a new primary, whose partition may differ, so the remaining
  // requests are counted again against it.
  always_comb begin
    park_exempt = is_stash_src(i_cmd.prim.src) ||
        (!i_cmd.arm && (i_cmd.prim.part != prim_r[i_cmd.id].part));
    head_exempt = park_stash_r[head_r[i_cmd.id]] ||
        (park_part_r[head_r[i_cmd.id]] != prim_r[i_cmd.id].part);

    rearm_count = '0;
    for (int unsigned pend = 0; pend < PEND_ENTRIES; pend++) begin
      if (parked_r[pend] && (owner_r[pend] == i_cmd.id) &&
          !(i_cmd.pop && (head_r[i_cmd.id] == pend_id_t'(pend))) &&
          (park_stash_r[pend] || (park_part_r[pend] != i_cmd.prim.part))) begin
        rearm_count += park_count_t'(1);
      end
    end

    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      exempt_count_nxt[idx] = exempt_count_r[idx];
    end
    if (i_cmd.pop) begin
      exempt_count_nxt[i_cmd.id] -= park_count_t'(head_exempt);
    end
    if (i_cmd.park) begin
      exempt_count_nxt[i_cmd.id] += park_count_t'(park_exempt);
    end
    if (i_cmd.arm) begin
      exempt_count_nxt[i_cmd.id] = rearm_count + park_count_t'(i_cmd.park && park_exempt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        exempt_count_r[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        exempt_count_r[idx] <= exempt_count_nxt[idx];
      end
    end
  end

  // At-cap count per partition
  // Returned fills waiting at issue count in every mode, because at a loaded
  // slice they would otherwise take every MSHR while the host ports keep sending.
  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      capped[idx] = valid_r[idx] &&
          (((state_r[idx] == MS_SEND) && held[idx]) || (state_r[idx] == MS_FILLED));
    end
    for (int unsigned part = 0; part < PARTS; part++) begin
      cap_count[part] = '0;
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        cap_count[part] += cap_count_t'(capped[idx] && (prim_r[idx].part == part_t'(part)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_cap_r <= '0;
    end else begin
      for (int unsigned part = 0; part < PARTS; part++) begin
        at_cap_r[part] <= (cap_count[part] >= cap_count_t'(HOLD_LIMIT));
      end
    end
  end

  assign o_at_cap  = at_cap_r;

  // ==========================================================================
  // Line reads to memory
  // ==========================================================================

  assign send_load = (send_gnt != '0) && (!rd_valid_r || i_mem_rd_ready);

  hly_arb #(
      .N(MSHRS)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (send_req),
      .i_iso      (iso),
      .i_low      (low),
      .i_age_limit(i_age_limit),
      .i_take     (send_load),
      .o_gnt      (send_gnt),
      .o_gnt_idx  (send_id)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else if (send_load) begin
      rd_valid_r <= 1'b1;
    end else if (i_mem_rd_ready) begin
      rd_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_load) begin
      rd_r.la   <= la_r[send_id];
      rd_r.id   <= send_id;
      rd_r.part <= prim_r[send_id].part;
      rd_r.iso  <= prim_r[send_id].iso;
    end
  end

  assign o_mem_rd_valid = rd_valid_r;
  assign o_mem_rd       = rd_r;

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  always_comb begin
    valid_nxt      = valid_r;
    prim_valid_nxt = prim_valid_r;
    install_nxt    = install_r;
    fill_err_nxt   = fill_err_r;
    serve_fill_nxt = serve_fill_r;
    locked_nxt     = locked_r;
    listed_nxt     = listed_r;
    ovl_nxt        = ovl_r;
    parked_nxt     = parked_r;
    o_ovl_free     = 1'b0;
    o_ovl_free_id  = ovl_id_r[i_cmd.id];
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      state_nxt[idx] = state_r[idx];
      head_nxt[idx]  = head_r[idx];
      tail_nxt[idx]  = tail_r[idx];
    end

    if (send_load) begin
      state_nxt[send_id] = MS_WAIT;
    end

    if (i_fill_valid) begin
      state_nxt[i_fill.id]    = MS_FILLED;
      fill_err_nxt[i_fill.id] = i_fill.err;
    end

    // Alloc and arm
    if (i_cmd.alloc) begin
      valid_nxt[i_cmd.id]  = 1'b1;
      listed_nxt[i_cmd.id] = 1'b0;
    end
    if (i_cmd.arm) begin
      o_ovl_free               = ovl_r[i_cmd.id] && !i_cmd.alloc;
      ovl_nxt[i_cmd.id]        = i_cmd.ovl;
      state_nxt[i_cmd.id]      = MS_SEND;
      prim_valid_nxt[i_cmd.id] = i_cmd.prim_valid;
      install_nxt[i_cmd.id]    = i_cmd.install;
      serve_fill_nxt[i_cmd.id] = 1'b0;
      locked_nxt[i_cmd.id]     = 1'b0;
    end

    // Fill op done
    if (i_cmd.fill_done) begin
      state_nxt[i_cmd.id]      = MS_REPLAY;
      locked_nxt[i_cmd.id]     = i_cmd.install;
      serve_fill_nxt[i_cmd.id] = !i_cmd.install;
      prim_valid_nxt[i_cmd.id] = 1'b0;
      if (!listed_r[i_cmd.id]) begin
        valid_nxt[i_cmd.id] = 1'b0;
        ovl_nxt[i_cmd.id]   = 1'b0;
        o_ovl_free          = ovl_r[i_cmd.id];
      end
    end

    // End of fill service
    if (i_cmd.stop_fill) begin
      serve_fill_nxt[i_cmd.id] = 1'b0;
    end

    // Head leaves after its replay
    if (i_cmd.pop) begin
      parked_nxt[head_r[i_cmd.id]] = 1'b0;
      if (head_r[i_cmd.id] == tail_r[i_cmd.id]) begin
        listed_nxt[i_cmd.id] = 1'b0;
        if (!i_cmd.arm) begin
          valid_nxt[i_cmd.id] = 1'b0;
          ovl_nxt[i_cmd.id]   = 1'b0;
          o_ovl_free          = ovl_r[i_cmd.id];
        end
      end else begin
        head_nxt[i_cmd.id] = next_r[head_r[i_cmd.id]];
      end
    end

    // Park at the tail
    if (i_cmd.park) begin
      parked_nxt[i_cmd.pend] = 1'b1;
      tail_nxt[i_cmd.id] = i_cmd.pend;
      listed_nxt[i_cmd.id] = 1'b1;
      if (!listed_r[i_cmd.id] || i_cmd.alloc) begin
        head_nxt[i_cmd.id] = i_cmd.pend;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      prim_valid_r <= '0;
      install_r    <= '0;
      fill_err_r   <= '0;
      serve_fill_r <= '0;
      locked_r     <= '0;
      listed_r     <= '0;
      ovl_r        <= '0;
      parked_r     <= '0;
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        state_r[idx] <= MS_SEND;
        head_r[idx]  <= '0;
        tail_r[idx]  <= '0;
      end
    end else begin
      valid_r      <= valid_nxt;
      prim_valid_r <= prim_valid_nxt;
      install_r    <= install_nxt;
      fill_err_r   <= fill_err_nxt;
      serve_fill_r <= serve_fill_nxt;
      locked_r     <= locked_nxt;
      listed_r     <= listed_nxt;
      ovl_r        <= ovl_nxt;
      parked_r     <= parked_nxt;
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        state_r[idx] <= state_nxt[idx];
        head_r[idx]  <= head_nxt[idx];
        tail_r[idx]  <= tail_nxt[idx];
      end
    end
  end

  // Entry fields
  always_ff @(posedge i_clk) begin
    if (i_cmd.alloc) begin
      la_r[i_cmd.id] <= i_cmd.la;
    end
    if (i_cmd.arm) begin
      prim_r[i_cmd.id]   <= i_cmd.prim;
      ovl_id_r[i_cmd.id] <= i_cmd.ovl_id;
    end
    if (i_cmd.fill_done) begin
      lock_way_r[i_cmd.id] <= i_cmd.way;
    end
    if (i_cmd.park && listed_r[i_cmd.id] && !i_cmd.alloc) begin
      next_r[tail_r[i_cmd.id]] <= i_cmd.pend;
    end
    if (i_cmd.park) begin
      owner_r[i_cmd.pend]      <= i_cmd.id;
      park_stash_r[i_cmd.pend] <= is_stash_src(i_cmd.prim.src);
      park_part_r[i_cmd.pend]  <= i_cmd.prim.part;
    end
  end

  // ==========================================================================
  // Fill buffer
  // ==========================================================================

  hly_rf_1r1w #(
      .WIDTH   (LINE_W),
      .DEPTH   (MSHRS),
      .READ_LAT(2)
  ) u_fill_buf (
      .i_clk  (i_clk),
      .i_re   (i_fb_rd),
      .i_raddr(i_fb_rd_id),
      .o_rdata(o_fb_data),
      .i_we   (i_fill_valid),
      .i_waddr(i_fill.id),
      .i_wdata(i_fill.data),
      .i_wmask('1)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_valid      = valid_r;
  assign o_locked     = locked_r & valid_r;
  assign o_serve_fill = serve_fill_r;
  assign o_fill_err   = fill_err_r;
  assign o_install    = install_r;
  assign o_prim_valid = prim_valid_r;
  assign o_ovl        = ovl_r;

  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      o_la[idx]       = la_r[idx];
      o_lock_way[idx] = lock_way_r[idx];
      o_prim[idx]     = prim_r[idx];
      o_ovl_id[idx]   = ovl_id_r[idx];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> valid_r[i_fill.id] && (state_r[i_fill.id] == MS_WAIT));

  a_mem_rd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_valid && !i_mem_rd_ready ##1 $past(i_rst_n) |-> o_mem_rd_valid && $stable(o_mem_rd));

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.alloc |-> !valid_r[i_cmd.id]);

  a_cmd_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd.arm || i_cmd.park || i_cmd.pop || i_cmd.fill_done) && !i_cmd.alloc |->
      valid_r[i_cmd.id]);

  // Kept overlay re-arms
  a_keep_rearms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd.keep |-> i_cmd.pop && i_cmd.arm && i_cmd.ovl && (i_cmd.ovl_id == head_r[i_cmd.id]));

  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.pop |-> listed_r[i_cmd.id]);

  a_fill_done_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd.fill_done |-> state_r[i_cmd.id] == MS_FILLED);

  // Arbiter classes from the primary requests
  for (genvar idx = 0; idx < MSHRS; idx++) begin : g_arb_class
    a_arb_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[idx] |-> (u_send_arb.i_iso[idx] == prim_r[idx].iso) &&
        (u_send_arb.i_low[idx] == i_rd_low[prim_r[idx].part]) &&
        (u_fill_arb.i_iso[idx] == prim_r[idx].iso) && !u_fill_arb.i_low[idx] &&
        (u_replay_arb.i_iso[idx] == prim_r[idx].iso) && !u_replay_arb.i_low[idx]);
  end

  // Over-budget entries last
  a_send_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (send_req & ~low) != '0 |-> !low[send_id] || u_send_arb.aged_r[send_id]);

  // Held MSHRs never sent
  a_hold_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_load |-> !i_rd_hold[prim_r[send_id].part] || exempt[send_id]);

  // Exempting requests counted as a scan of the pending entries finds them
  park_count_t exempt_scan[MSHRS];

  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      exempt_scan[idx] = '0;
    end
    for (int unsigned pend = 0; pend < PEND_ENTRIES; pend++) begin
      if (parked_r[pend] &&
          (park_stash_r[pend] || (park_part_r[pend] != prim_r[owner_r[pend]].part))) begin
        exempt_scan[owner_r[pend]] += park_count_t'(1);
      end
    end
  end

  for (genvar idx = 0; idx < MSHRS; idx++) begin : g_exempt_count
    a_exempt_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        exempt_count_r[idx] == exempt_scan[idx]);
  end

  c_rearm_keeps_exempt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd.arm && !i_cmd.alloc && (rearm_count != '0));

  a_stash_exempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd.park && is_stash_src(i_cmd.prim.src) ##1 $past(i_rst_n) |-> !held[$past(i_cmd.id)]);

  a_foreign_exempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd.park && !i_cmd.alloc && i_cmd.prim.part != prim_r[i_cmd.id].part ##1 $past(i_rst_n) |->
      !held[$past(i_cmd.id)]);

  // At-cap counts. They are kept outside g_at_cap because Verilator keeps a
  // single past sample of a variable declared in a generate block, which every
  // instance of the block then reads.
  mshr_vec_t                   send_held;
  mshr_vec_t                   filled;
  mshr_vec_t [PARTS-1:0]       in_part;
  logic      [PARTS-1:0][31:0] send_held_count;
  logic      [PARTS-1:0][31:0] filled_count;

  always_comb begin
    for (int unsigned idx = 0; idx < MSHRS; idx++) begin
      send_held[idx] = valid_r[idx] && (state_r[idx] == MS_SEND) && held[idx];
      filled[idx]    = valid_r[idx] && (state_r[idx] == MS_FILLED);
    end
    for (int unsigned part = 0; part < PARTS; part++) begin
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        in_part[part][idx] = (prim_r[idx].part == part_t'(part));
      end
      send_held_count[part] = $countones(send_held & in_part[part]);
      filled_count[part]    = $countones(filled & in_part[part]);
    end
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_at_cap
    a_at_cap_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) |->
        o_at_cap[part] == ($past(send_held_count[part]) + $past(filled_count[part]) >= HOLD_LIMIT));

    // Without a hold only returned fills can raise the bit
    a_at_cap_unheld :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && !$past(i_rd_hold[part]) && ($past(filled_count[part]) < HOLD_LIMIT) |->
        !o_at_cap[part]);

    c_at_cap_filled_only :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && !$past(o_at_cap[part]) && ($past(send_held_count[part]) == 0) &&
        o_at_cap[part]);
  end

  // Parked entry owners
  for (genvar pend = 0; pend < PEND_ENTRIES; pend++) begin : g_parked
    a_parked_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        parked_r[pend] |-> valid_r[owner_r[pend]] && listed_r[owner_r[pend]]);
  end

  c_send_iso_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      send_load && iso[send_id] && (send_req & ~iso) != '0);

  c_fill_iso_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_take && iso[o_fill_id] && (fill_req & ~iso) != '0);

  c_replay_iso_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_take && iso[o_replay_id] && (replay_req & ~iso) != '0);

  a_mem_rd_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_load ##1 $past(i_rst_n) |->
      o_mem_rd.part == prim_r[o_mem_rd.id].part && o_mem_rd.iso == prim_r[o_mem_rd.id].iso);

  // One MSHR per line
  for (genvar idx_a = 0; idx_a < MSHRS; idx_a++) begin : g_one_per_line
    for (genvar idx_b = idx_a + 1; idx_b < MSHRS; idx_b++) begin : g_pair
      a_one_mshr_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(valid_r[idx_a] && valid_r[idx_b] && la_r[idx_a] == la_r[idx_b]));
    end
  end
`endif

endmodule
