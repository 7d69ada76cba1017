// ============================================================================
// tb_ring_mgr.sv : ring manager against a model of the ring decisions
// ============================================================================

module tb_ring_mgr #(
    parameter int unsigned PORT = 0
);

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned STALL_LIMIT = 8;

  // DUT ports of the stash port under test
  hly_rec_cfg_t                                  rec_cfg;
  hly_ring_ptr_t                                 rec_prod;
  logic                                          space_valid;
  hly_space_req_t                                space;
  logic                                          space_ready;
  hly_space_gnt_t                                space_gnt;
  logic                                          retire_valid;
  hly_retire_t                                   retire;

  // The model drives stash port PORT, and the other port stays idle with its
  // record ring off
  logic           [STASH_PORTS-1:0]              port_space_valid;
  hly_space_req_t [STASH_PORTS-1:0]              port_space;
  logic           [STASH_PORTS-1:0]              port_retire_valid;
  hly_retire_t    [STASH_PORTS-1:0]              port_retire;
  hly_rec_ring_t  [STASH_PORTS-1:0]              port_rec_ring;
  hly_ring_ptr_t  [STASH_PORTS-1:0]              port_rec_prod;
  logic           [STASH_PORTS-1:0]              port_space_ready;
  hly_space_gnt_t [STASH_PORTS-1:0]              port_space_gnt;

  always_comb begin
    port_rec_ring           = '0;
    port_space_valid        = '0;
    port_space              = '0;
    port_retire_valid       = '0;
    port_retire             = '0;
    port_rec_ring[PORT]     = rec_ring(rec_cfg);
    port_space_valid[PORT]  = space_valid;
    port_space[PORT]        = space;
    port_retire_valid[PORT] = retire_valid;
    port_retire[PORT]       = retire;
  end

  assign rec_prod    = port_rec_prod[PORT];
  assign space_ready = port_space_ready[PORT];
  assign space_gnt   = port_space_gnt[PORT];

  `include "tb_ring_common.svh"

  hly_ring_mgr #(
      .INFLIGHT(INFLIGHT)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ring          (ring_cfg),
      .o_ring_prod     (ring_prod),
      .o_ring_cons_set (ring_cons_set),
      .o_ring_cons     (ring_cons),
      .o_ring_inflight (ring_inflight),
      .i_snapshot      (snapshot),
      .o_ring_loss     (ring_loss),
      .i_rec           (port_rec_ring),
      .o_rec_prod      (port_rec_prod),
      .i_win_active    (win_active),
      .i_win_shadow    (shadow_of(win_shadow)),
      .i_win_changed   (win_changed),
      .i_commit_pending(commit_pending),
      .o_win_busy      (win_busy),
      .i_space_valid   (port_space_valid),
      .i_space         (port_space),
      .o_space_ready   (port_space_ready),
      .o_space_gnt     (port_space_gnt),
      .i_retire_valid  (port_retire_valid),
      .i_retire        (port_retire),
      .i_cap           (cap_cfg),
      .i_cap_trigger   (cap_trigger),
      .i_cap_free      (cap_free),
      .o_cap_status    (cap_status),
      .o_cap_lock      (cap_lock),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  // ==========================================================================
  // Scenario knobs
  // ==========================================================================

  int            req_rate;  // percent of cycles a new request is offered
  int            store_rate;  // percent of requests that store
  int            retire_rate;  // percent of cycles the oldest burst retires
  int            cons_rate;  // percent of cycles a ring consumer moves
  int            cons_step;  // largest consumer move in lines
  int            rec_cons_rate;  // percent of cycles the record consumer moves
  int            toggle_rate;  // per mille of cycles a ring enable is toggled
  int            commit_rate;  // per mille of cycles a commit is started
  int            chan_mask;  // channels requests use
  int            one_line;  // every burst is one line
  int            fixed_lines;  // lines of every burst, 0 for random lengths

  // ==========================================================================
  // Model
  // ==========================================================================

  hly_ring_ptr_t m_rec_rsv;
  hly_ring_ptr_t m_rec_vis;
  hly_ring_ptr_t m_rec_cons;
  int            m_rec_gen;
  burst_t        m_bursts      [$];
  bit            m_rec_en_prev;
  int            stall;

  // Outcome counts for the coverage check at the end
  int            n_grant;
  int            n_stored;
  int            n_backpressure;
  int            n_commit_hold;
  int            n_rec_full;

  function automatic bit rec_full();
    longint ring;
    ring = entries_of(rec_cfg.size);
    return (ring == 0) || (fill_of(m_rec_cons, m_rec_rsv, ring) >= ring);
  endfunction

  // Whether the model would grant the presented request now
  function automatic bit can_grant();
    if (!rec_cfg.en || rec_full()) begin
      return 1'b0;
    end
    if (!space.store) begin
      return 1'b1;
    end
    return store_grantable(route_of(PORT, int'(space.channel)), longint'(space.lines));
  endfunction

  // Check one grant against the model and apply it
  task automatic model_grant();
    burst_t         burst;
    hly_space_gnt_t gnt;
    int             r;
    bit             overwrite;

    gnt = space_gnt;
    overwrite = 1'b0;
    burst = '{
        stored: 1'b0,
        ring: 0,
        epoch: 1'b0,
        win: 0,
        lines: int'(space.lines),
        gen: 0,
        rec_gen: m_rec_gen,
        entries: 0,
        rec_entries: entries_of(rec_cfg.size),
        cap: 1'b0,
        seg: 0,
        end_burst: 1'b0
    };
    n_grant++;

    // Record slot
    if (!rec_cfg.en || rec_full()) begin
      fail("grant while the record ring is disabled or full");
    end
    check_rec_slot("", gnt, rec_cfg.base, rec_cfg.part, m_rec_rsv);
    m_rec_rsv = advance(m_rec_rsv, 1, entries_of(rec_cfg.size));

    if (!space.store) begin
      n_record_only++;
      if (gnt.drop != DROP_NONE) begin
        fail($sformatf("record-only request dropped with %s", gnt.drop.name()));
      end
    end else begin
      r = route_of(PORT, int'(space.channel));
      if (r < 0) begin
        n_no_ring++;
        if (gnt.drop != DROP_NO_RING) begin
          fail($sformatf("channel %0d has no ring, grant %s", space.channel, gnt.drop.name()));
        end
      end else begin
        grant_ring("", PORT, r, int'(space.lines), gnt, burst, overwrite);
        n_stored += int'(burst.stored);
      end
    end
    if ((ring_cons_set != '0) != overwrite) begin
      fail($sformatf("consumer set %b without an overwrite", ring_cons_set));
    end
    m_bursts.push_back(burst);
  endtask

  // Retirement of the oldest burst, the record slot in the record ring's
  // size at its grant
  task automatic model_retire(burst_t burst);
    if (burst.rec_gen == m_rec_gen) begin
      m_rec_vis = advance(m_rec_vis, 1, burst.rec_entries);
    end
    if (burst.stored) begin
      retire_ring(burst);
    end
  endtask

  // ==========================================================================
  // Cycle: model, consumers and stimulus in a fixed order at each edge
  // ==========================================================================

  task automatic model_cycle();
    // Snapshot takes the losses of earlier grants
    if (snapshot) begin
      m_snap = m_loss;
    end

    cap_pulses();
    if (space_valid && space_ready) begin
      model_grant();
      stall = 0;
    end else begin
      if (ring_cons_set != '0) begin
        fail("consumer set without a grant");
      end
      if (space_valid && can_grant()) begin
        stall++;
      end else begin
        stall = 0;
      end
      if (space_valid && !can_grant()) begin
        if (!rec_cfg.en || rec_full()) begin
          n_rec_full++;
        end else if (commit_pending) begin
          n_commit_hold++;
        end else begin
          n_backpressure++;
        end
      end
    end
    if (stall > STALL_LIMIT) begin
      fail("request not granted while the model can grant it");
      stall = 0;
    end

    cap_frees();
    if (retire_valid) begin
      model_retire(m_bursts.pop_front());
    end

    // Enable edges, after the grant and retirement of the same cycle
    for (int r = 0; r < RINGS; r++) begin
      if (ring_cfg[r].en != m_en_prev[r]) begin
        stall = 0;
      end
      ring_enable_edge(r);
    end
    if (rec_cfg.en && !m_rec_en_prev) begin
      m_rec_rsv = '0;
      m_rec_vis = '0;
      m_rec_gen++;
    end
    if (rec_cfg.en != m_rec_en_prev) begin
      stall = 0;
    end
    m_rec_en_prev  = rec_cfg.en;
    m_pending_prev = commit_pending;
    n_swaps += int'(commit_done);

    // Error log entries, a cycle after their grant
    if (err_valid) begin
      if (m_errs.size() == 0) begin
        fail("error logged without a no-window grant");
      end else begin
        nowin_t expected;
        expected = m_errs.pop_front();
        if (err.cause != ERR_STASH_NOWIN || err.src != ERR_SRC_W'(PORT ? ERR_SRC_STASH1 : ERR_SRC_STASH) ||
            err.addr != expected.addr) begin
          fail($sformatf(
               "error %s source %0d address %h, model address %h",
               err.cause.name(),
               err.src,
               err.addr,
               expected.addr
               ));
        end
      end
    end
  endtask

  // Consumers of the rings and of the record ring
  task automatic consumers();
    for (int r = 0; r < RINGS; r++) begin
      consume_ring(r, cons_rate, cons_step);
    end
    if (rec_cfg.en && m_rec_en_prev && $urandom_range(99) < rec_cons_rate) begin
      if (rec_consume(m_rec_cons, m_rec_vis, rec_cfg.size)) begin
        rec_cfg.cons <= m_rec_cons;
      end
    end
  endtask

  // Requests held until taken with at most INFLIGHT bursts open, and the
  // retirement of the oldest open burst
  task automatic stimulus();
    hly_space_req_t req;
    if (!space_valid || space_ready) begin
      space_valid <= 1'b0;
      if (traffic_on && m_bursts.size() < INFLIGHT && $urandom_range(99) < req_rate) begin
        req = new_request(chan_mask, store_rate);
        if (one_line) begin
          req.lines = burst_lines_t'(1);
        end
        if (fixed_lines != 0) begin
          req.lines = burst_lines_t'(fixed_lines);
        end
        space_valid <= 1'b1;
        space       <= req;
      end
    end

    retire_valid <= 1'b0;
    if (m_bursts.size() > 0 && $urandom_range(99) < retire_rate) begin
      retire_valid <= 1'b1;
      retire       <= retire_of(m_bursts[0]);
    end

    snapshot <= ($urandom_range(99) < 3);
  endtask

  task automatic check_producers();
    hly_ring_ptr_t expected;
    check_ring_producers();
    expected = prod_expected(rec_cfg.en, m_rec_en_prev, m_rec_vis);
    if (rec_prod != expected) begin
      fail($sformatf("record producer %h, model %h", rec_prod, expected));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      space_valid  <= 1'b0;
      retire_valid <= 1'b0;
      snapshot     <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      check_producers();
      check_capture();
      model_cycle();
      consumers();
      stimulus();
      cap_stimulus();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check_losses_and_windows();
      for (int r = 0; r < RINGS; r++) begin
        int open_bursts;
        open_bursts = 0;
        foreach (m_bursts[k]) open_bursts += int'(m_bursts[k].stored && m_bursts[k].ring == r);
        if (ring_inflight[r] != (open_bursts != 0)) begin
          fail($sformatf(
               "ring %0d in flight %0b, model %0d bursts", r, ring_inflight[r], open_bursts));
        end
      end
    end
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================

  task automatic enable_rec();
    rec_cfg.en   = 1'b1;
    rec_cfg.cons = '0;
    m_rec_cons   = '0;
  endtask

  task automatic reset_dut();
    reset_rings(PORT);
    rec_cfg = '{en: 1'b0, part: 3'd5, base: 20'h12345, size: 8'd1, cons: '0, wmark: '0};
    m_rec_rsv = '0;
    m_rec_vis = '0;
    m_rec_cons = '0;
    m_rec_gen = 0;
    m_rec_en_prev = 1'b0;
    stall = 0;
    m_bursts.delete();
    release_reset();
    rec_cfg.en = 1'b1;
    @(negedge clk);
  endtask

  task automatic knobs(int req, int store, int retire_pct, int cons, int step, int rec_cons);
    req_rate      = req;
    store_rate    = store;
    retire_rate   = retire_pct;
    cons_rate     = cons;
    cons_step     = step;
    rec_cons_rate = rec_cons;
  endtask

  // Wait for every open burst to retire
  task automatic drain();
    traffic_on = 1'b0;
    while (space_valid || m_bursts.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Each policy on its own ring, producer ahead of the consumer and behind it
  task automatic run_policies();
    for (int policy = 0; policy < 4; policy++) begin
      set_ring(0, 1'b1, 2'(policy), 8'h0F, 8'd1, PORT);
      set_ring(1, 1'b1, 2'(policy), 8'hF0, 8'd2, PORT);
      chan_mask = 8'hFF;

      // Producer faster
      knobs(90, 95, 70, 20, 16, 60);
      traffic_on = 1'b1;
      repeat (9000) @(negedge clk);

      // Consumer faster
      knobs(60, 95, 70, 60, 96, 60);
      repeat (5000) @(negedge clk);
      drain();
      set_ring(0, 1'b0, 2'(policy), 8'h0F, 8'd1, PORT);
      set_ring(1, 1'b0, 2'(policy), 8'hF0, 8'd2, PORT);
      @(negedge clk);
    end
  endtask

  // Rings disabled and enabled again under traffic
  task automatic run_enable();
    for (int r = 0; r < 4; r++) begin
      set_ring(r, 1'b1, 2'(r), 8'(8'h3 << (2 * r)), 8'd1, PORT);
    end
    chan_mask = 8'hFF;
    knobs(90, 90, 40, 50, 64, 60);
    traffic_on = 1'b1;
    for (int step = 0; step < 400; step++) begin
      int r;
      repeat ($urandom_range(60, 2)) @(negedge clk);
      r = $urandom_range(3);
      if (ring_cfg[r].en) begin
        ring_cfg[r].en = 1'b0;
      end else begin
        enable_ring(r);
      end
      // Twice in a row, so a burst can outlive two enables
      if ($urandom_range(3) == 0) begin
        repeat (3) @(negedge clk);
        ring_cfg[r].en = !ring_cfg[r].en;
        if (ring_cfg[r].en) begin
          ring_cfg[r].cons = '0;
          m_cons[r] = '0;
        end
      end
      // The record ring too, now and then
      if ($urandom_range(20) == 0) begin
        rec_cfg.en = 1'b0;
        repeat ($urandom_range(6, 2)) @(negedge clk);
        enable_rec();
      end
    end
    drain();
  endtask

  // Sizes rewritten while disabled, with bursts of the old size in flight.
  // Rings of 2 MiB fill past their first MiB, so a retirement in the new
  // size of 1 MiB would land elsewhere.
  int n_resized_retire;
  int n_rec_resized_retire;

  task automatic run_size_hold();
    logic [RING_SIZE_W-1:0] size;
    int                     open_before;
    for (int r = 0; r < 2; r++) begin
      set_ring(r, 1'b1, 2'd1, 8'(8'h0F << (4 * r)), 8'd2, PORT);
    end
    chan_mask = 8'hFF;
    n_resized_retire = 0;
    traffic_on = 1'b1;
    for (int step = 0; step < 40; step++) begin
      int r;
      knobs(95, 95, 60, 50, 64, 80);
      repeat ($urandom_range(3000, 500)) @(negedge clk);
      r = $urandom_range(1);

      // Slow retirement, so bursts are open when the ring is disabled
      knobs(95, 95, 5, 50, 64, 80);
      repeat (40) @(negedge clk);
      ring_cfg[r].en = 1'b0;
      @(negedge clk);
      size = (ring_cfg[r].size == 8'd2) ? 8'd1 : 8'd2;
      ring_cfg[r].size = size;
      open_before = 0;
      foreach (m_bursts[k]) begin
        if (m_bursts[k].stored && m_bursts[k].ring == r && m_bursts[k].gen == m_gen[r]) begin
          open_before++;
        end
      end
      n_resized_retire += open_before;

      // The record ring too, every fourth step
      if (step % 4 == 0) begin
        rec_cfg.en = 1'b0;
        @(negedge clk);
        rec_cfg.size = (rec_cfg.size == 8'd1) ? 8'd2 : 8'd1;
      end
      knobs(95, 95, 60, 50, 64, 80);
      repeat ($urandom_range(400, 100)) @(negedge clk);
      if (!rec_cfg.en) begin
        enable_rec();
      end
      enable_ring(r);
    end
    drain();

    // Record ring of 2 MiB filled past its first MiB, then shrunk with
    // records open
    rec_cfg.en = 1'b0;
    @(negedge clk);
    rec_cfg.size = 8'd2;
    @(negedge clk);
    enable_rec();
    knobs(100, 20, 90, 60, 64, 95);
    traffic_on = 1'b1;
    while (m_rec_vis.off < 24'(LINES_MB + 100)) @(negedge clk);
    knobs(100, 20, 5, 60, 64, 95);
    repeat (40) @(negedge clk);
    rec_cfg.en = 1'b0;
    @(negedge clk);
    rec_cfg.size = 8'd1;
    n_rec_resized_retire = m_bursts.size();
    knobs(100, 20, 60, 60, 64, 95);
    repeat (200) @(negedge clk);
    enable_rec();
    drain();

    for (int r = 0; r < 2; r++) begin
      set_ring(r, 1'b0, 2'd0, 8'h00, 8'd1, PORT);
    end
    rec_cfg.en   = 1'b0;
    @(negedge clk);
    rec_cfg.size = 8'd1;
  endtask

  // Commits that move, break and restore ring windows under traffic
  task automatic run_commit();
    hly_win_table_t table_value;
    for (int r = 0; r < 4; r++) begin
      set_ring(r, 1'b1, 2'd1, 8'(8'h3 << (2 * r)), 8'(r + 1), PORT);
    end
    chan_mask = 8'hFF;
    knobs(90, 95, 30, 40, 64, 60);
    traffic_on = 1'b1;
    for (int step = 0; step < 120; step++) begin
      int w;
      repeat ($urandom_range(80, 5)) @(negedge clk);
      table_value = win_active;
      w = $urandom_range(3);
      case ($urandom_range(
          7
      ))
        0: table_value[w].remap = mb_t'($urandom());
        1: table_value[w].cacheable = !table_value[w].cacheable;
        2: table_value[w].part = part_t'($urandom());
        3: table_value[w].limit = table_value[w].base + mb_t'($urandom_range(9));
        4: table_value[4+w] = ring_win(w, mb_t'(16 * w + 64), mb_t'(16 * w + 64), '0);
        // A lower window takes only the first or only the last MiB of ring w
        5: begin
          w = $urandom_range(3, 1);
          table_value[w-1] = ring_win(w - 1, ring_cfg[w].base, ring_cfg[w].base, '0);
        end
        6: begin
          w = $urandom_range(3, 1);
          table_value[w-1] = ring_win(
              w - 1,
              ring_cfg[w].base + mb_t'(ring_cfg[w].size) - 1,
              ring_cfg[w].base + mb_t'(ring_cfg[w].size) - 1,
              '0
          );
        end
        default: table_value[4+w] = '0;
      endcase
      // Now and then the table goes back to one window per ring
      if ($urandom_range(5) == 0) begin
        for (int r = 0; r < 4; r++) begin
          table_value[r] =
              ring_win(r, mb_t'(16 * r + 64), mb_t'(16 * r + 64 + 7), mb_t'(1000 + 16 * r));
        end
      end
      commit_table(table_value);
    end
    drain();
    default_windows();
  endtask

  // Channels without a ring and rings outside their windows
  task automatic run_errors();
    hly_win_table_t table_value;
    chan_mask = 8'hFF;
    knobs(80, 80, 60, 60, 64, 60);
    set_ring(0, 1'b1, 2'd2, 8'h03, 8'd1, PORT);
    set_ring(1, 1'b1, 2'd1, 8'h0C, 8'd12, PORT);
    set_ring(2, 1'b1, 2'd0, 8'h30, 8'd1, PORT);
    set_ring(3, 1'b1, 2'd1, 8'h00, 8'd1, PORT);
    table_value = win_active;
    // Ring 1 crosses out of its window, ring 2's window names ring 3
    table_value[2].ring = 3'd3;
    commit_table(table_value);
    traffic_on = 1'b1;
    repeat (3000) @(negedge clk);

    // Each fault in turn on ring 0
    for (int k = 0; k < 6; k++) begin
      table_value = win_active;
      case (k)
        0: table_value[0].cacheable = 1'b0;
        1: table_value[0].mode = MODE_NORMAL;
        2: table_value[0].en = 1'b0;
        3: table_value[0].mode = MODE_BYPASS;
        4: table_value[0].ring = 3'd7;
        default: table_value[0] = ring_win(0, mb_t'(64), mb_t'(71), mb_t'(1000));
      endcase
      commit_table(table_value);
      repeat (1500) @(negedge clk);
    end
    drain();

    // A ring at the top of the address space and one of size zero
    ring_cfg[0].en = 1'b0;
    ring_cfg[1].en = 1'b0;
    @(negedge clk);
    ring_cfg[0].base = '1;
    ring_cfg[0].size = 8'd2;
    ring_cfg[1].size = 8'd0;
    @(negedge clk);
    @(negedge clk);
    enable_ring(0);
    enable_ring(1);
    traffic_on = 1'b1;
    repeat (1000) @(negedge clk);
    drain();
    for (int r = 0; r < 4; r++) begin
      set_ring(r, 1'b0, 2'd0, 8'h00, 8'd1, PORT);
    end
    default_windows();
  endtask

  // Record ring full: its consumer stops, then catches up
  task automatic run_rec_full();
    set_ring(0, 1'b1, 2'd1, 8'hFF, 8'd1, PORT);
    chan_mask = 8'hFF;
    knobs(95, 50, 80, 60, 64, 0);
    traffic_on = 1'b1;
    repeat (36000) @(negedge clk);
    knobs(95, 50, 80, 60, 64, 90);
    repeat (6000) @(negedge clk);
    drain();
    set_ring(0, 1'b0, 2'd1, 8'hFF, 8'd1, PORT);
  endtask

  // One-line bursts offered back to back are granted every second cycle
  task automatic run_throughput();
    int start_grants;
    int start_cycle;
    set_ring(0, 1'b1, 2'd1, 8'h0F, 8'd1, PORT);
    set_ring(1, 1'b1, 2'd2, 8'h30, 8'd1, PORT);
    chan_mask = 8'h7F;
    one_line  = 1;
    knobs(100, 80, 100, 90, 64, 100);
    traffic_on = 1'b1;
    repeat (100) @(negedge clk);
    start_grants = n_grant;
    start_cycle  = cycle;
    repeat (4000) @(negedge clk);
    if (2 * (n_grant - start_grants) < cycle - start_cycle - 2) begin
      fail($sformatf("%0d grants in %0d cycles", n_grant - start_grants, cycle - start_cycle));
    end
    drain();
    one_line = 0;
  endtask

  // ==========================================================================
  // Capture scenarios
  // ==========================================================================

  // Capture ring r with 2^log2_segs segments and CAP_POST of post lines
  task automatic set_capture(int r, logic [7:0] map, logic [RING_SIZE_W-1:0] size,
                             int log2_segs, longint post);
    set_ring(r, 1'b0, 2'd3, map, size, PORT);
    @(negedge clk);
    cap_cfg[r].log2_segs = log2_segs_t'(log2_segs);
    cap_cfg[r].post      = ring_off_t'(post);
    @(negedge clk);
    enable_ring(r);
  endtask

  task automatic capture_off(int r);
    ring_cfg[r].en = 1'b0;
    @(negedge clk);
  endtask

  // Placement and wrap inside a segment, for every segment count and a ring
  // whose segments are not a power of two in lines
  task automatic run_cap_wrap();
    chan_mask = 8'hFF;
    for (int log2_segs = 1; log2_segs <= 4; log2_segs++) begin
      set_capture(0, 8'h0F, 8'd1, log2_segs, 100);
      set_capture(1, 8'hF0, 8'd3, log2_segs, 0);
      knobs(90, 95, 70, 20, 16, 60);
      traffic_on = 1'b1;
      cap_rate   = 0;
      repeat (4000) @(negedge clk);

      // Triggers and frees move the active segment
      cap_rate  = 20;
      free_rate = 20;
      repeat (8000) @(negedge clk);
      cap_rate  = 0;
      free_rate = 0;
      drain();
      capture_off(0);
      capture_off(1);
    end
  endtask

  // End bursts at CAP_POST of 0, of one burst and of a segment less one burst
  int n_end_at[3];
  int n_trig_end_at[3];

  task automatic run_cap_post();
    longint seg_lines;
    longint post;
    chan_mask = 8'hFF;
    for (int pick = 0; pick < 3; pick++) begin
      for (int lengths = 0; lengths < 2; lengths++) begin
        int ends_before;
        int trig_ends_before;
        seg_lines = (longint'(2) * LINES_MB) >> 2;
        post = (pick == 0) ? 0 : (pick == 1) ? 64 : seg_lines - 64;
        set_capture(0, 8'hFF, 8'd2, 2, post);
        fixed_lines = (lengths == 0) ? 64 : 0;
        knobs(95, 90, 80, 20, 16, 60);
        ends_before      = n_end_burst;
        trig_ends_before = n_trig_end_burst;
        traffic_on       = 1'b1;
        cap_rate         = 40;
        free_rate        = 60;
        repeat (pick == 2 ? 30000 : 6000) @(negedge clk);
        cap_rate  = 0;
        free_rate = 0;
        drain();
        n_end_at[pick] += n_end_burst - ends_before;
        n_trig_end_at[pick] += n_trig_end_burst - trig_ends_before;
        capture_off(0);
      end
    end
    fixed_lines = 0;
  endtask

  // Slow retirements keep a segment closing, and triggers written then are
  // refused
  task automatic run_cap_lock();
    chan_mask = 8'hFF;
    set_capture(0, 8'h0F, 8'd1, 3, 64);
    set_capture(1, 8'hF0, 8'd1, 1, 0);
    traffic_on = 1'b1;
    for (int step = 0; step < 40; step++) begin
      knobs(90, 95, 2, 20, 16, 60);
      cap_rate  = 100;
      free_rate = 50;
      repeat (600) @(negedge clk);
      knobs(90, 95, 80, 20, 16, 60);
      repeat (300) @(negedge clk);
    end
    cap_rate  = 0;
    free_rate = 0;
    drain();
    capture_off(0);
    capture_off(1);
  endtask

  int n_rise_retire;

  // Disable and enable with the end burst in flight: its retirement passes
  // without a lock. Every other round the end burst retires while the ring is
  // disabled and locks as usual.
  task automatic run_cap_enable();
    chan_mask = 8'hFF;
    for (int round = 0; round < 80; round++) begin
      int wait_cycles;
      set_capture(0, 8'hFF, 8'd1, 2, longint'($urandom_range(256)));
      knobs(90, 95, 0, 20, 16, 60);
      traffic_on = 1'b1;
      repeat (20) @(negedge clk);

      // Trigger written while nothing retires
      while (cycle - apb_last < 3) @(negedge clk);
      apb_last = cycle;
      trig_wait[0] = trigger_accepted(0);
      wait_cycles = 0;
      while (m_cap_state[0] != 3 && wait_cycles < 400) begin
        @(negedge clk);
        wait_cycles++;
      end
      traffic_on = 1'b0;
      repeat (4) @(negedge clk);
      ring_cfg[0].en = 1'b0;
      repeat ($urandom_range(6, 1)) @(negedge clk);
      if (round % 2 == 1) begin
        knobs(0, 0, 80, 20, 16, 60);
        while (m_bursts.size() != 0) @(negedge clk);
      end

      // The end burst retires in the cycle in which the enable reaches the
      // ring manager, which is after the enable
      if (round % 4 == 2 && m_cap_state[0] == 3) begin
        knobs(0, 0, 0, 20, 16, 60);
        while (m_bursts.size() != 0 && !m_bursts[0].end_burst) begin
          retire_rate = 100;
          @(negedge clk);
          retire_rate = 0;
          @(negedge clk);
        end
        retire_rate = 100;
        @(negedge clk);
        retire_rate = 0;
        n_rise_retire += int'(m_bursts.size() != 0);
      end
      enable_ring(0);
      repeat ($urandom_range(3)) @(negedge clk);
      knobs(90, 95, 80, 20, 16, 60);
      traffic_on = 1'b1;
      repeat (40) @(negedge clk);
      drain();
      capture_off(0);
      // Locked segments are freed between rounds
      while (cycle - apb_last < 3) @(negedge clk);
      apb_last = cycle;
      free_wait[0] = '1;
      repeat (4) @(negedge clk);
    end
  endtask

  // Frees of locked segments and of others, which are ignored, and triggers
  // refused while every other segment is locked
  task automatic run_cap_free();
    chan_mask = 8'hFF;
    set_capture(0, 8'h0F, 8'd1, 1, 0);
    set_capture(1, 8'hF0, 8'd2, 4, 32);
    knobs(90, 95, 70, 20, 16, 60);
    traffic_on = 1'b1;
    for (int step = 0; step < 20; step++) begin
      cap_rate  = 200;
      free_rate = 5;
      repeat (1500) @(negedge clk);
      cap_rate  = 20;
      free_rate = 300;
      repeat (1500) @(negedge clk);
    end
    cap_rate  = 0;
    free_rate = 0;
    drain();
    capture_off(0);
    capture_off(1);
  endtask

  // Capture rings among the others, with triggers, frees and enable toggles
  task automatic run_cap_random();
    for (int r = 0; r < RINGS; r++) begin
      int log2_segs;
      set_ring(r, 1'b0, ($urandom_range(1) == 0) ? 2'd3 : 2'($urandom()), 8'($urandom()),
               8'($urandom_range(2, 1)), PORT);
      log2_segs = $urandom_range(4, 1);
      cap_cfg[r].log2_segs = log2_segs_t'(log2_segs);
      cap_cfg[r].post = ring_off_t'($urandom_range(
          int'((entries_of(ring_cfg[r].size) >> log2_segs) - 64)));
      if ($urandom_range(2) == 0) begin
        cap_cfg[r].post = ring_off_t'($urandom_range(128));
      end
    end
    @(negedge clk);
    for (int r = 0; r < RINGS; r++) begin
      if ($urandom_range(3) != 0) begin
        enable_ring(r);
      end
    end
    chan_mask  = 8'hFF;
    traffic_on = 1'b1;
    for (int step = 0; step < 60; step++) begin
      knobs($urandom_range(100, 20), $urandom_range(100, 50), $urandom_range(90, 5),
            ($urandom_range(1) == 0) ? 0 : $urandom_range(90, 5), $urandom_range(128, 1),
            $urandom_range(90, 20));
      cap_rate  = $urandom_range(100);
      free_rate = $urandom_range(100);
      repeat ($urandom_range(2000, 200)) @(negedge clk);
      if ($urandom_range(2) == 0) begin
        int r;
        r = $urandom_range(RINGS - 1);
        if (ring_cfg[r].en) begin
          ring_cfg[r].en = 1'b0;
        end else begin
          enable_ring(r);
        end
      end
    end
    cap_rate  = 0;
    free_rate = 0;
    drain();
  endtask

  // Everything at once
  task automatic run_random();
    // A quarter of the rings belong to the idle port, and no burst may reach them
    for (int r = 0; r < RINGS; r++) begin
      set_ring(r, 1'($urandom_range(1)), 2'($urandom()), 8'($urandom()), 8'($urandom_range(2, 1)), PORT);
      ring_cfg[r].port = ($urandom_range(3) == 0) ? !1'(PORT) : 1'(PORT);
    end
    chan_mask  = 8'hFF;
    traffic_on = 1'b1;
    for (int step = 0; step < 60; step++) begin
      knobs($urandom_range(100, 20), $urandom_range(100, 50), $urandom_range(90, 10),
            ($urandom_range(1) == 0) ? 0 : $urandom_range(90, 5), $urandom_range(128, 1),
            $urandom_range(90, 20));
      repeat ($urandom_range(2000, 200)) @(negedge clk);
      if ($urandom_range(2) == 0) begin
        int r;
        r = $urandom_range(RINGS - 1);
        ring_cfg[r].en = !ring_cfg[r].en;
        if (ring_cfg[r].en) begin
          ring_cfg[r].cons = '0;
          m_cons[r] = '0;
        end
      end
      if ($urandom_range(3) == 0) begin
        hly_win_table_t table_value;
        int w;
        table_value = win_active;
        w = $urandom_range(RINGS - 1);
        table_value[w].remap = mb_t'($urandom());
        table_value[w].iso = !table_value[w].iso;
        commit_table(table_value);
      end
    end

    // Consumers stop at the end, so every enabled ring fills whatever the walk did
    knobs(100, 100, 90, 0, 1, 90);
    repeat (40000) @(negedge clk);
    knobs(50, 100, 90, 90, 128, 90);
    repeat (2000) @(negedge clk);
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    clear_counts();
    n_grant = 0;
    n_stored = 0;
    n_backpressure = 0;
    n_commit_hold = 0;
    n_rec_full = 0;
    chan_mask = 8'hFF;
    one_line = 0;
    fixed_lines = 0;
    n_end_at = '{0, 0, 0};
    n_rise_retire = 0;
    n_trig_end_at = '{0, 0, 0};
    knobs(0, 0, 50, 0, 1, 0);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    reset_dut();
    case (test_name)
      "policies": run_policies();
      "enable":   run_enable();
      "commit":   run_commit();
      "errors":   run_errors();
      "rec_full": run_rec_full();
      "throughput": run_throughput();
      "size_hold": run_size_hold();
      "cap_wrap": run_cap_wrap();
      "cap_post": run_cap_post();
      "cap_lock": run_cap_lock();
      "cap_enable": run_cap_enable();
      "cap_free": run_cap_free();
      "cap_random": run_cap_random();
      default:    run_random();
    endcase
    repeat (10) @(negedge clk);
    check_errors_logged();

    $display(
        "grants %0d: stored %0d, record only %0d, no ring %0d, no window %0d, full %0d, overwrite %0d",
        n_grant, n_stored, n_record_only, n_no_ring, n_no_win, n_full, n_overwrite);
    $display(
        "waits: backpressure %0d, commit %0d, record ring %0d; stale retirements %0d, swaps %0d",
        n_backpressure, n_commit_hold, n_rec_full, n_stale_retire, n_swaps);
    $display(
        "capture: stored %0d, trigger %0d (on the pulse's cycle %0d), end %0d (both %0d), wraps %0d, segment changes %0d, locks %0d, frees %0d, closing cycles %0d, refused %0d, passed %0d",
        n_cap_stored, n_trig_burst, n_pulse_on_grant, n_end_burst, n_trig_end_burst, n_seg_wrap,
        n_seg_change, n_lock, n_free, n_closing, n_cap_refused, n_cap_pass);

    // Each scenario must reach the cases it is for
    case (test_name)
      "policies": begin
        if (n_overwrite == 0 || n_full == 0 || n_backpressure == 0) begin
          fail("policies: a policy never acted");
        end
      end
      "enable": begin
        if (n_stale_retire == 0) fail("enable: no burst outlived its ring's enable");
      end
      "commit": begin
        if (n_commit_hold == 0 || n_swaps < 100) fail("commit: no decision waited on a commit");
      end
      "errors": begin
        if (n_no_ring == 0 || n_no_win == 0) fail("errors: no-ring or no-window never seen");
      end
      "rec_full": begin
        if (n_rec_full == 0) fail("rec_full: the record ring never filled");
      end
      "size_hold": begin
        if (n_resized_retire == 0 || n_rec_resized_retire == 0) begin
          fail("size_hold: no burst retired after its ring or the record ring was resized");
        end
      end
      "throughput": begin
        if (n_stored == 0 || n_no_ring == 0) fail("throughput: no stored or no-ring grant");
      end
      "cap_wrap": begin
        if (n_seg_wrap < 8 || n_seg_change == 0 || n_lock == 0) begin
          fail("cap_wrap: too few segment wraps or no segment change");
        end
      end
      "cap_post": begin
        for (int pick = 0; pick < 3; pick++) begin
          if (n_end_at[pick] == 0) fail($sformatf("cap_post: no end burst at POST pick %0d", pick));
        end
        if (n_trig_end_at[0] == 0 || n_trig_end_at[1] == 0 || n_trig_end_at[2] != 0) begin
          fail("cap_post: trigger bursts that end their capture not as expected");
        end
      end
      "cap_lock": begin
        if (n_lock < 20 || n_closing < 1000 || n_cap_refused == 0 || n_pulse_on_grant == 0) begin
          fail("cap_lock: too few locks, closing cycles, refusals or pulses on a grant");
        end
      end
      "cap_enable": begin
        if (n_cap_pass < 20 || n_lock < 20 || n_rise_retire < 5) begin
          fail("cap_enable: too few passed or locked end bursts");
        end
      end
      "cap_free": begin
        if (n_free < 20 || n_cap_refused < 20 || n_lock < 20) begin
          fail("cap_free: too few frees, refusals or locks");
        end
      end
      "cap_random": begin
        if (n_lock == 0 || n_free == 0 || n_seg_wrap == 0 || n_stored == n_cap_stored) begin
          fail("cap_random: capture and other rings not both exercised");
        end
      end
      default: begin
        if (n_stored == 0 || n_overwrite + n_full + n_backpressure == 0) begin
          fail("random: nothing stored or no ring filled");
        end
      end
    endcase
    if (n_grant < 1000) begin
      fail($sformatf("only %0d grants", n_grant));
    end

    report_result();
  end

  initial watchdog();

endmodule
