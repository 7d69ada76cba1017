// ============================================================================
// tb_ring_two_port.sv : ring manager with both stash ports
// ============================================================================

module tb_ring_two_port;

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned PORTS = STASH_PORTS;
  localparam int unsigned WATCHDOG = 600000;

  // A request the model can grant is taken in its first or second cycle and
  // granted in the next. A change that makes its decision again (an enable
  // edge of one of its port's rings, a consumer move on a full ring, a commit
  // edge) allows a few more.
  localparam int WAIT_LIMIT = 2;
  localparam int REMAKE_SLACK = 4;

  `include "tb_ring_common.svh"

  // DUT ports of both stash ports
  hly_rec_ring_t  [  PORTS-1:0]              rec_cfg;
  hly_ring_ptr_t  [  PORTS-1:0]              rec_prod;
  logic           [  PORTS-1:0]              space_valid;
  hly_space_req_t [  PORTS-1:0]              space;
  logic           [  PORTS-1:0]              space_ready;
  hly_space_gnt_t [  PORTS-1:0]              space_gnt;
  logic           [  PORTS-1:0]              retire_valid;
  hly_retire_t    [  PORTS-1:0]              retire;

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
      .i_rec           (rec_cfg),
      .o_rec_prod      (rec_prod),
      .i_win_active    (win_active),
      .i_win_shadow    (win_shadow),
      .i_win_changed   (win_changed),
      .i_commit_pending(commit_pending),
      .o_win_busy      (win_busy),
      .i_space_valid   (space_valid),
      .i_space         (space),
      .o_space_ready   (space_ready),
      .o_space_gnt     (space_gnt),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .i_cap           (cap_cfg),
      .i_cap_trigger   (cap_trigger),
      .i_cap_free      (cap_free),
      .o_cap_status    (cap_status),
      .o_cap_lock      (cap_lock),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  // ==========================================================================
  // Scenario knobs, per port
  // ==========================================================================

  int req_rate[PORTS];  // percent of cycles a new request is offered, 100 back to back
  int store_rate[PORTS];  // percent of requests that store
  int retire_rate[PORTS];  // percent of cycles the port's oldest burst retires
  int cons_rate[PORTS];  // percent of cycles a consumer of the port's rings moves
  int cons_step[PORTS];  // largest consumer move in lines
  int rec_cons_rate[PORTS];  // percent of cycles the port's record consumer moves
  int chan_mask[PORTS];  // channels the port's requests use
  int fixed_lines[PORTS];  // lines of every burst, 0 for random lengths
  int offer_period[PORTS];  // a request offered every so many cycles, 0 for req_rate
  int offer_phase[PORTS];
  int offers[PORTS][$];  // cycles of offers not yet granted

  // Grant spacing that a port must keep while it presents back to back
  bit gap_check[PORTS];
  int last_grant[PORTS];
  int gap_grants[PORTS];

  // ==========================================================================
  // Model
  // ==========================================================================

  int m_open[RINGS];
  hly_ring_ptr_t m_rec_rsv[PORTS];
  hly_ring_ptr_t m_rec_vis[PORTS];
  hly_ring_ptr_t m_rec_cons[PORTS];
  int m_rec_gen[PORTS];
  bit m_rec_en_prev[PORTS];
  burst_t m_bursts[PORTS][$];

  // Waits and what the last cycle showed
  int wait_count[PORTS];
  int valid_age[PORTS];
  bit grantable_prev[PORTS];
  int short_prev[PORTS];
  hly_ring_ptr_t cons_prev[RINGS];
  int open_prev[RINGS];
  int inflight_miss[RINGS];

  // Outcome counts for the checks at the end
  int n_grant[PORTS];
  int n_stored[PORTS];
  int n_held[PORTS];
  int n_dual_retire;
  int n_back_to_back;
  int n_port_moves;
  int n_inflight_seen;
  int max_offer_wait;

  function automatic bit rec_full(int p);
    longint ring;
    ring = entries_of(rec_cfg[p].size);
    return (ring == 0) || (fill_of(m_rec_cons[p], m_rec_rsv[p], ring) >= ring);
  endfunction

  // Ring that the presented request of port p is short of space in, -1 for none
  function automatic int short_ring(int p);
    int     r;
    longint ring;
    if (!space_valid[p] || !space[p].store) begin
      return -1;
    end
    r = route_of(p, int'(space[p].channel));
    if (r < 0 || ring_window(r) < 0 || ring_cfg[r].policy == POLICY_CAPTURE) begin
      return -1;
    end
    ring = entries_of(ring_cfg[r].size);
    if (ring - fill_of(m_cons[r], m_rsv[r], ring) >= longint'(space[p].lines)) begin
      return -1;
    end
    return r;
  endfunction

  // Whether the model would grant port p's presented request now
  function automatic bit can_grant(int p);
    if (!rec_cfg[p].en || rec_full(p)) begin
      return 1'b0;
    end
    if (!space[p].store) begin
      return 1'b1;
    end
    return store_grantable(route_of(p, int'(space[p].channel)), longint'(space[p].lines));
  endfunction

  // Check one grant of port p against the model and apply it
  task automatic model_grant(int p);
    burst_t         burst;
    hly_space_gnt_t gnt;
    hly_space_req_t req;
    int             r;
    bit             overwrite;

    gnt = space_gnt[p];
    req = space[p];
    overwrite = 1'b0;
    burst = '{
        stored: 1'b0,
        ring: 0,
        epoch: 1'b0,
        win: 0,
        lines: int'(req.lines),
        gen: 0,
        rec_gen: m_rec_gen[p],
        entries: 0,
        rec_entries: entries_of(rec_cfg[p].size),
        cap: 1'b0,
        seg: 0,
        end_burst: 1'b0
    };
    n_grant[p]++;

    // Record slot of the port's own record ring
    if (!rec_cfg[p].en || rec_full(p)) begin
      fail($sformatf("port %0d granted while its record ring is disabled or full", p));
    end
    check_rec_slot($sformatf("port %0d ", p), gnt, rec_cfg[p].base, rec_cfg[p].part,
                   m_rec_rsv[p]);
    m_rec_rsv[p] = advance(m_rec_rsv[p], 1, entries_of(rec_cfg[p].size));

    if (!req.store) begin
      n_record_only++;
      if (gnt.drop != DROP_NONE) begin
        fail($sformatf("port %0d record-only request dropped with %s", p, gnt.drop.name()));
      end
    end else begin
      r = route_of(p, int'(req.channel));

      // Ring ownership, whatever the model says
      if (gnt.drop != DROP_NO_RING && int'(ring_cfg[gnt.ring].port) != p) begin
        fail($sformatf(
             "port %0d channel %0d went to ring %0d of port %0d",
             p,
             req.channel,
             gnt.ring,
             ring_cfg[gnt.ring].port
             ));
      end

      if (r < 0) begin
        n_no_ring++;
        if (gnt.drop != DROP_NO_RING) begin
          fail($sformatf(
               "port %0d channel %0d has no ring, grant %s", p, req.channel, gnt.drop.name()));
        end
      end else begin
        grant_ring($sformatf("port %0d ", p), p, r, int'(req.lines), gnt, burst, overwrite);
        if (burst.stored) begin
          n_stored[p]++;
          m_open[r]++;
        end
      end
    end
    if (ring_cons_set != '0 && !overwrite) begin
      fail($sformatf("consumer set %b without an overwrite", ring_cons_set));
    end
    m_bursts[p].push_back(burst);

    // Spacing of back-to-back grants
    if (gap_check[p] && last_grant[p] >= 0 && cycle - last_grant[p] != 2) begin
      fail($sformatf(
           "port %0d granted %0d cycles after its last grant, every second cycle expected",
           p,
           cycle - last_grant[p]
           ));
    end
    if (gap_check[p]) begin
      gap_grants[p]++;
    end
    last_grant[p] = cycle;

    // Wait of a scheduled offer
    if (offer_period[p] != 0) begin
      int offered;
      offered = offers[p].pop_front();
      if (cycle - offered > max_offer_wait) begin
        max_offer_wait = cycle - offered;
      end
    end
  endtask

  // Retirement of port p's oldest burst, the record slot in the record
  // ring's size at its grant
  task automatic model_retire(int p, burst_t burst);
    if (burst.rec_gen == m_rec_gen[p]) begin
      m_rec_vis[p] = advance(m_rec_vis[p], 1, burst.rec_entries);
    end
    if (burst.stored) begin
      retire_ring(burst);
      m_open[burst.ring]--;
    end
  endtask

  // ==========================================================================
  // Cycle: model, consumers and stimulus in a fixed order at each edge
  // ==========================================================================

  // Whether a change in this cycle may make port p's waiting decision again
  function automatic bit remade(int p);
    int r;
    for (int ring_idx = 0; ring_idx < RINGS; ring_idx++) begin
      if (ring_cfg[ring_idx].en != m_en_prev[ring_idx] && int'(ring_cfg[ring_idx].port) == p) begin
        return 1'b1;
      end
    end
    if (rec_cfg[p].en != m_rec_en_prev[p] || commit_pending != m_pending_prev || commit_done) begin
      return 1'b1;
    end
    r = short_ring(p);
    if (r >= 0 && ring_cfg[r].cons != cons_prev[r]) begin
      return 1'b1;
    end
    r = short_prev[p];
    if (valid_age[p] > 0 && r >= 0 && ring_cfg[r].cons != cons_prev[r]) begin
      return 1'b1;
    end
    return valid_age[p] > 0 && can_grant(p) != grantable_prev[p];
  endfunction

  task automatic model_cycle();
    bit grantable [PORTS];
    int short_seen[PORTS];

    if (snapshot) begin
      m_snap = m_loss;
    end

    // Decisions: one stage, so one grant a cycle
    if (space_ready == '1) begin
      fail("both ports granted in one cycle");
    end
    for (int p = 0; p < PORTS; p++) begin
      grantable[p]  = space_valid[p] && can_grant(p);
      short_seen[p] = short_ring(p);
      if (space_ready[p] && !space_valid[p]) begin
        fail($sformatf("port %0d ready without a request", p));
      end
      if (space_valid[p] && space_ready[p] && valid_age[p] == 0) begin
        fail($sformatf("port %0d granted in the first cycle of its request", p));
      end
      if (space_valid[p] && !space_ready[p]) begin
        if (remade(p)) begin
          wait_count[p] = -REMAKE_SLACK;
        end
        if (grantable[p]) begin
          wait_count[p]++;
        end else begin
          n_held[p]++;
          wait_count[p] = 0;
        end
        if (wait_count[p] > WAIT_LIMIT) begin
          fail($sformatf(
               "port %0d waited %0d cycles with a request the model can grant", p, wait_count[p]));
          wait_count[p] = 0;
        end
      end else begin
        wait_count[p] = 0;
      end
    end
    cap_pulses();
    for (int p = 0; p < PORTS; p++) begin
      if (space_valid[p] && space_ready[p]) begin
        model_grant(p);
      end
    end
    if (!(space_valid & space_ready) && ring_cons_set != '0) begin
      fail("consumer set without a grant");
    end
    for (int p = 0; p < PORTS; p++) begin
      valid_age[p]  = (space_valid[p] && !space_ready[p]) ? valid_age[p] + 1 : 0;
      short_prev[p] = short_seen[p];
    end

    // Frees, then retirements of both ports
    cap_frees();
    if (retire_valid == '1) begin
      n_dual_retire++;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (retire_valid[p]) begin
        model_retire(p, m_bursts[p].pop_front());
      end
    end

    // Enable edges, after the grant and retirements of the same cycle
    for (int r = 0; r < RINGS; r++) begin
      ring_enable_edge(r);
      cons_prev[r] = ring_cfg[r].cons;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (rec_cfg[p].en && !m_rec_en_prev[p]) begin
        m_rec_rsv[p] = '0;
        m_rec_vis[p] = '0;
        m_rec_gen[p]++;
      end
      m_rec_en_prev[p]  = rec_cfg[p].en;
      grantable_prev[p] = space_valid[p] && !space_ready[p] && can_grant(p);
    end
    m_pending_prev = commit_pending;
    n_swaps += int'(commit_done);

    // Error log entries, a cycle after their grant, with the deciding port
    if (err_valid) begin
      if (m_errs.size() == 0) begin
        fail("error logged without a no-window grant");
      end else begin
        nowin_t expected;
        expected = m_errs.pop_front();
        if (err.cause != ERR_STASH_NOWIN || int'(err.src) != expected.src ||
            err.addr != expected.addr) begin
          fail($sformatf(
               "error %s source %0d address %h, model source %0d address %h",
               err.cause.name(),
               err.src,
               err.addr,
               expected.src,
               expected.addr
               ));
        end
      end
    end
  endtask

  // Consumers of each port's rings and record ring
  task automatic consumers();
    for (int r = 0; r < RINGS; r++) begin
      consume_ring(r, cons_rate[ring_cfg[r].port], cons_step[ring_cfg[r].port]);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (rec_cfg[p].en && m_rec_en_prev[p] && $urandom_range(99) < rec_cons_rate[p]) begin
        if (rec_consume(m_rec_cons[p], m_rec_vis[p], rec_cfg[p].size)) begin
          rec_cfg[p].cons <= m_rec_cons[p];
        end
      end
    end
  endtask

  function automatic bit wants_request(int p);
    if (offer_period[p] != 0) begin
      return offers[p].size() != 0;
    end
    return $urandom_range(99) < req_rate[p];
  endfunction

  // Requests held until taken with at most INFLIGHT bursts open on each
  // port, and the retirement of each port's oldest open burst
  task automatic stimulus();
    hly_space_req_t req;
    for (int p = 0; p < PORTS; p++) begin
      if (traffic_on && offer_period[p] != 0 && (cycle + 1) % offer_period[p] == offer_phase[p])
      begin
        offers[p].push_back(cycle + 1);
      end
      if (!space_valid[p] || space_ready[p]) begin
        space_valid[p] <= 1'b0;
        if (traffic_on && m_bursts[p].size() < INFLIGHT && wants_request(p)) begin
          req = new_request(chan_mask[p], store_rate[p]);
          if (fixed_lines[p] != 0) begin
            req.lines = burst_lines_t'(fixed_lines[p]);
          end
          space_valid[p] <= 1'b1;
          space[p]       <= req;
        end else if (gap_check[p] && traffic_on) begin
          fail($sformatf("port %0d could not present back to back (%0d open)", p, m_bursts[p].size()
               ));
        end
      end

      retire_valid[p] <= 1'b0;
      if (m_bursts[p].size() > 0 && $urandom_range(99) < retire_rate[p]) begin
        retire_valid[p] <= 1'b1;
        retire[p]       <= retire_of(m_bursts[p][0]);
      end
    end
    snapshot <= ($urandom_range(99) < 3);
  endtask

  task automatic check_producers();
    hly_ring_ptr_t expected;
    check_ring_producers();
    for (int p = 0; p < PORTS; p++) begin
      expected = prod_expected(rec_cfg[p].en, m_rec_en_prev[p], m_rec_vis[p]);
      if (rec_prod[p] != expected) begin
        fail($sformatf("port %0d record producer %h, model %h", p, rec_prod[p], expected));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      space_valid  <= '0;
      retire_valid <= '0;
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

  // In-flight flags after each edge. INFLIGHT may show the open count of
  // this cycle or of the one before, and may differ from both for a single
  // cycle.
  always @(negedge clk) begin
    if (rst_n) begin
      check_losses_and_windows();
      for (int r = 0; r < RINGS; r++) begin
        if (ring_inflight[r] != (m_open[r] != 0) && ring_inflight[r] != (open_prev[r] != 0)) begin
          inflight_miss[r]++;
          if (inflight_miss[r] > 1) begin
            fail($sformatf(
                 "ring %0d INFLIGHT %0b with %0d bursts open", r, ring_inflight[r], m_open[r]));
          end
        end else begin
          inflight_miss[r] = 0;
        end
        open_prev[r] = m_open[r];
        n_inflight_seen += int'(ring_inflight[r]);
      end
    end
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================

  task automatic enable_rec(int p);
    rec_cfg[p].en   = 1'b1;
    rec_cfg[p].cons = '0;
    m_rec_cons[p]   = '0;
  endtask

  task automatic all_rings_off();
    for (int r = 0; r < RINGS; r++) begin
      ring_cfg[r].en = 1'b0;
    end
    @(negedge clk);
  endtask

  task automatic reset_dut();
    reset_rings(0);
    rec_cfg[0] = '{en: 1'b0, part: 3'd5, base: 20'h12345, size: 8'd1, cons: '0};
    rec_cfg[1] = '{en: 1'b0, part: 3'd6, base: 20'h23456, size: 8'd1, cons: '0};
    for (int r = 0; r < RINGS; r++) begin
      m_open[r] = 0;
      cons_prev[r] = '0;
      open_prev[r] = 0;
      inflight_miss[r] = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      m_rec_rsv[p] = '0;
      m_rec_vis[p] = '0;
      m_rec_cons[p] = '0;
      m_rec_gen[p] = 0;
      m_rec_en_prev[p] = 1'b0;
      m_bursts[p].delete();
      offers[p].delete();
      wait_count[p] = 0;
      valid_age[p] = 0;
      grantable_prev[p] = 1'b0;
      short_prev[p] = -1;
      last_grant[p] = -1;
      gap_check[p] = 1'b0;
    end
    release_reset();
    enable_rec(0);
    enable_rec(1);
    @(negedge clk);
  endtask

  task automatic knobs(int p, int req, int store, int retire_pct, int cons, int step, int rec_cons);
    req_rate[p]      = req;
    store_rate[p]    = store;
    retire_rate[p]   = retire_pct;
    cons_rate[p]     = cons;
    cons_step[p]     = step;
    rec_cons_rate[p] = rec_cons;
  endtask

  task automatic start_gap_check(int p);
    last_grant[p] = -1;
    gap_grants[p] = 0;
    gap_check[p]  = 1'b1;
  endtask

  task automatic stop_gap_check(int p, int expected, string what);
    gap_check[p] = 1'b0;
    if (gap_grants[p] < expected) begin
      fail($sformatf(
           "%s: port %0d had %0d back-to-back grants, at least %0d expected",
           what,
           p,
           gap_grants[p],
           expected
           ));
    end
  endtask

  // Wait for every open burst of both ports to retire
  task automatic drain();
    traffic_on = 1'b0;
    while (space_valid != '0 || m_bursts[0].size() != 0 || m_bursts[1].size() != 0) begin
      @(negedge clk);
    end
    for (int p = 0; p < PORTS; p++) begin
      offers[p].delete();
      offer_period[p] = 0;
    end
    repeat (4) @(negedge clk);
  endtask

  // Port h held for a number of cycles while port f presents back to back
  // and keeps a grant every second cycle
  task automatic hold_phase(int h, int f, int cycles, string what, bit check_held,
                            output int held);
    int start;
    start = n_held[h];
    start_gap_check(f);
    repeat (cycles) @(negedge clk);
    stop_gap_check(f, cycles / 2 - 10, what);
    held = n_held[h] - start;
    if (check_held && held < cycles - 100) begin
      fail($sformatf("%s: port %0d held %0d cycles", what, h, held));
    end
  endtask

  // Wait until port p presents a request the model holds
  task automatic wait_held(int p, int limit, string what);
    int start;
    start = cycle;
    while (!(space_valid[p] && !can_grant(
        p
    ))) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: port %0d never held", what, p));
        return;
      end
    end
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // Back-to-back decisions on one port, then on both, then 64-byte bursts
  // offered every second cycle on both ports in and out of phase
  task automatic run_rate();
    int start_grants;
    int start_cycle;
    set_ring(0, 1'b1, 2'd1, 8'h0F, 8'd1, 0);
    set_ring(1, 1'b1, 2'd1, 8'h0F, 8'd1, 1);
    set_ring(2, 1'b1, 2'd2, 8'h30, 8'd1, 0);
    set_ring(3, 1'b1, 2'd2, 8'h30, 8'd1, 1);
    for (int p = 0; p < PORTS; p++) begin
      chan_mask[p]   = 8'h7F;
      fixed_lines[p] = 1;
    end
    traffic_on = 1'b1;

    // One port alone, each in turn
    for (int p = 0; p < PORTS; p++) begin
      knobs(p, 100, 80, 100, 90, 64, 100);
      knobs(1 - p, 0, 80, 100, 90, 64, 100);
      repeat (50) @(negedge clk);
      start_gap_check(p);
      repeat (2000) @(negedge clk);
      stop_gap_check(p, 990, $sformatf("port %0d alone", p));
      drain();
      traffic_on = 1'b1;
    end

    // Both ports back to back: one grant every cycle, ports alternating
    knobs(0, 100, 80, 100, 90, 64, 100);
    knobs(1, 100, 80, 100, 90, 64, 100);
    repeat (50) @(negedge clk);
    start_gap_check(0);
    start_gap_check(1);
    start_grants = n_grant[0] + n_grant[1];
    start_cycle  = cycle;
    repeat (4000) @(negedge clk);
    n_back_to_back = n_grant[0] + n_grant[1] - start_grants;
    if (n_back_to_back < cycle - start_cycle - 2) begin
      fail($sformatf("both ports: %0d grants in %0d cycles", n_back_to_back, cycle - start_cycle));
    end
    stop_gap_check(0, 1990, "both ports");
    stop_gap_check(1, 1990, "both ports");
    drain();

    // 64-byte bursts every second cycle on both ports, in phase and out
    for (int phase = 0; phase < 2; phase++) begin
      max_offer_wait = 0;
      for (int p = 0; p < PORTS; p++) begin
        knobs(p, 0, 90, 70, 90, 64, 100);
        offer_period[p] = 2;
        offer_phase[p]  = (p == 1) ? phase : 0;
      end
      traffic_on = 1'b1;
      repeat (4000) @(negedge clk);
      for (int p = 0; p < PORTS; p++) begin
        if (offers[p].size() > 2) begin
          fail($sformatf("phase %0d: port %0d has %0d offers waiting", phase, p, offers[p].size()));
        end
      end
      drain();
      $display("64-byte bursts, phase %0d: longest wait from offer to grant %0d cycles", phase,
               max_offer_wait);
      if (max_offer_wait > WAIT_LIMIT) begin
        fail($sformatf("phase %0d: an offer waited %0d cycles for its grant", phase, max_offer_wait
             ));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      fixed_lines[p] = 0;
    end
  endtask

  // Port h's decision held in turn by a full backpressure ring, by consumer
  // moves that make its full-ring decision again, by its full record ring,
  // by a commit of its ring's window and by its disabled record ring, while
  // port f presents back to back and must keep a grant every second cycle
  task automatic run_held(int h);
    int f;
    int start;
    int held;
    hly_win_table_t table_value;
    f = 1 - h;
    set_ring(0, 1'b1, 2'd0, 8'h01, 8'd1, h);
    set_ring(1, 1'b1, 2'd1, 8'hFF, 8'd1, f);
    set_ring(2, 1'b1, 2'd1, 8'hFE, 8'd1, h);
    chan_mask[h]   = 8'h01;
    chan_mask[f]   = 8'hFF;
    fixed_lines[h] = 64;
    fixed_lines[f] = 1;
    knobs(h, 100, 100, 100, 0, 64, 100);
    knobs(f, 100, 90, 100, 90, 64, 100);
    traffic_on = 1'b1;

    // Backpressure ring full, its consumer stopped
    wait_held(h, 4000, "backpressure");
    hold_phase(h, f, 3000, "backpressure", 1'b1, held);

    // Consumer moves of one line that make the full-ring decision again
    knobs(h, 100, 100, 100, 40, 1, 100);
    start = n_grant[h];
    start_gap_check(f);
    repeat (6000) @(negedge clk);
    stop_gap_check(f, 2990, "remade decisions");
    if (n_grant[h] - start == 0) begin
      fail("remade decisions: the held port was never granted");
    end

    // Record ring full on the held port, its ring never short of space
    knobs(h, 100, 100, 100, 90, 64, 0);
    chan_mask[h] = 8'hFE;
    fixed_lines[h] = 1;
    start = cycle;
    while (!(space_valid[h] && rec_full(
        h
    ))) begin
      @(negedge clk);
      if (cycle - start > 40000) begin
        fail("record ring full: never filled");
        break;
      end
    end
    hold_phase(h, f, 3000, "record ring full", 1'b1, held);
    knobs(h, 100, 100, 100, 90, 64, 100);
    repeat (2000) @(negedge clk);

    // Commit of the held port's ring window, kept pending by a few of its
    // bursts that do not retire
    retire_rate[h] = 0;
    repeat (20) @(negedge clk);
    table_value = win_active;
    table_value[2].remap = table_value[2].remap + mb_t'(256);
    table_value[2].iso = !table_value[2].iso;
    win_shadow = table_value;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    wait_held(h, 400, "commit");
    hold_phase(h, f, 3000, "commit", 1'b0, held);
    if (!commit_pending || held < 2900) begin
      fail($sformatf("commit: pending %0b, port %0d held %0d cycles", commit_pending, h, held));
    end
    knobs(h, 100, 100, 100, 90, 64, 100);
    while (commit_pending) @(negedge clk);
    repeat (500) @(negedge clk);

    // Record ring of the held port disabled, then enabled again
    rec_cfg[h].en = 1'b0;
    repeat (4) @(negedge clk);
    hold_phase(h, f, 2000, "record ring disabled", 1'b1, held);
    enable_rec(h);
    start = n_grant[h];
    repeat (500) @(negedge clk);
    if (n_grant[h] - start < 100) begin
      fail($sformatf("record ring enabled: port %0d granted %0d times", h, n_grant[h] - start));
    end

    drain();
    default_windows();
    all_rings_off();
    for (int p = 0; p < PORTS; p++) begin
      fixed_lines[p] = 0;
      chan_mask[p]   = 8'hFF;
    end
  endtask

  // Rings shared out between the ports with overlapping channel maps, and
  // rings handed from one port to the other under traffic once their
  // bursts in flight have retired
  task automatic run_owner();
    for (int r = 0; r < RINGS; r++) begin
      set_ring(r, 1'b1, 2'($urandom_range(2)), 8'($urandom() | 8'h01 << (r % 8)), 8'd1, r % 2);
    end
    for (int p = 0; p < PORTS; p++) begin
      chan_mask[p] = 8'hFF;
      knobs(p, 90, 90, 60, 60, 64, 80);
    end
    traffic_on = 1'b1;
    for (int step = 0; step < 120; step++) begin
      int r;
      int start;
      repeat ($urandom_range(300, 20)) @(negedge clk);
      r = $urandom_range(RINGS - 1);
      ring_cfg[r].en = 1'b0;

      // Slow retirement now and then, so the hand-over waits for it
      if (step % 3 == 0) begin
        for (int p = 0; p < PORTS; p++) begin
          retire_rate[p] = 5;
        end
        repeat ($urandom_range(40, 5)) @(negedge clk);
        for (int p = 0; p < PORTS; p++) begin
          retire_rate[p] = 60;
        end
      end
      start = cycle;
      while (m_open[r] != 0) begin
        @(negedge clk);
        if (cycle - start > 20000) begin
          fail($sformatf("ring %0d: bursts never retired", r));
          break;
        end
      end
      repeat (3) @(negedge clk);
      if (ring_inflight[r]) begin
        fail($sformatf("ring %0d: INFLIGHT still set with no burst open", r));
      end
      ring_cfg[r].port = !ring_cfg[r].port;
      ring_cfg[r].channel_map = 8'($urandom());
      n_port_moves++;
      @(negedge clk);
      enable_ring(r);
    end
    drain();
  endtask

  // Capture rings on both ports, one-line and full bursts back to back, with
  // triggers, frees and enable toggles
  task automatic run_cap();
    set_ring(0, 1'b0, 2'd3, 8'h0F, 8'd1, 0);
    set_ring(1, 1'b0, 2'd3, 8'h0F, 8'd1, 1);
    set_ring(2, 1'b0, 2'd1, 8'hF0, 8'd1, 0);
    set_ring(3, 1'b0, 2'd3, 8'hF0, 8'd2, 1);
    cap_cfg[0] = '{log2_segs: log2_segs_t'(2), post: ring_off_t'(200)};
    cap_cfg[1] = '{log2_segs: log2_segs_t'(1), post: ring_off_t'(0)};
    cap_cfg[3] = '{log2_segs: log2_segs_t'(4), post: ring_off_t'(64)};
    @(negedge clk);
    for (int r = 0; r < 4; r++) begin
      enable_ring(r);
    end
    for (int p = 0; p < PORTS; p++) begin
      chan_mask[p] = 8'hFF;
    end
    traffic_on = 1'b1;
    for (int step = 0; step < 30; step++) begin
      for (int p = 0; p < PORTS; p++) begin
        knobs(p, 100, 100, $urandom_range(95, 30), 20, 16, 80);
        fixed_lines[p] = (step % 3 == 0) ? 1 : (step % 3 == 1) ? 64 : 0;
      end
      cap_rate  = $urandom_range(300, 50);
      free_rate = $urandom_range(300, 50);
      repeat ($urandom_range(1500, 500)) @(negedge clk);
      if (step % 5 == 4) begin
        int r;
        r = (step % 2 == 0) ? 0 : 3;
        ring_cfg[r].en = 1'b0;
        repeat ($urandom_range(8, 1)) @(negedge clk);
        enable_ring(r);
      end
    end
    cap_rate  = 0;
    free_rate = 0;
    for (int p = 0; p < PORTS; p++) begin
      fixed_lines[p] = 0;
    end
    drain();
  endtask

  // Everything at once on both ports
  task automatic run_random();
    for (int r = 0; r < RINGS; r++) begin
      set_ring(r, 1'($urandom_range(1)), 2'($urandom()), 8'($urandom()), 8'($urandom_range(2, 1)),
               $urandom_range(1));
    end
    for (int p = 0; p < PORTS; p++) begin
      chan_mask[p] = 8'hFF;
    end
    traffic_on = 1'b1;
    for (int step = 0; step < 80; step++) begin
      for (int p = 0; p < PORTS; p++) begin
        knobs(p, $urandom_range(100, 20), $urandom_range(100, 50), $urandom_range(90, 10),
              ($urandom_range(1) == 0) ? 0 : $urandom_range(90, 5), $urandom_range(128, 1),
              $urandom_range(90, 20));
      end
      repeat ($urandom_range(1500, 200)) @(negedge clk);
      case ($urandom_range(
          5
      ))
        0: begin
          int r;
          r = $urandom_range(RINGS - 1);
          if (ring_cfg[r].en) begin
            ring_cfg[r].en = 1'b0;
          end else begin
            enable_ring(r);
          end
        end
        1: begin
          hly_win_table_t table_value;
          int w;
          table_value = win_active;
          w = $urandom_range(RINGS - 1);
          table_value[w].remap = mb_t'($urandom());
          table_value[w].iso = !table_value[w].iso;

          // Now and then a ring leaves its window, or comes back to it
          if ($urandom_range(2) == 0) begin
            table_value[w].cacheable = !table_value[w].cacheable;
          end
          commit_table(table_value);
        end
        2: begin
          int p;
          p = $urandom_range(1);
          rec_cfg[p].en = 1'b0;
          repeat ($urandom_range(30, 2)) @(negedge clk);
          enable_rec(p);
        end
        3: begin
          // Hand a disabled ring with nothing in flight to the other port
          for (int r = 0; r < RINGS; r++) begin
            if (!ring_cfg[r].en && m_open[r] == 0) begin
              ring_cfg[r].port = !ring_cfg[r].port;
              n_port_moves++;
              @(negedge clk);
              enable_ring(r);
              break;
            end
          end
        end
        default: ;
      endcase
    end

    // Consumers stop at the end, so every enabled ring fills whatever the walk did
    for (int p = 0; p < PORTS; p++) begin
      knobs(p, 100, 100, 90, 0, 1, 90);
    end
    repeat (30000) @(negedge clk);
    for (int p = 0; p < PORTS; p++) begin
      knobs(p, 50, 100, 90, 90, 128, 90);
    end
    repeat (2000) @(negedge clk);
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    clear_counts();
    n_dual_retire = 0;
    n_back_to_back = 0;
    n_port_moves = 0;
    n_inflight_seen = 0;
    max_offer_wait = 0;
    for (int p = 0; p < PORTS; p++) begin
      n_grant[p] = 0;
      n_stored[p] = 0;
      n_held[p] = 0;
      chan_mask[p] = 8'hFF;
      fixed_lines[p] = 0;
      offer_period[p] = 0;
      offer_phase[p] = 0;
      gap_grants[p] = 0;
      knobs(p, 0, 0, 50, 0, 1, 0);
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    reset_dut();
    case (test_name)
      "rate":  run_rate();
      "held": begin
        run_held(0);
        run_held(1);
      end
      "owner": run_owner();
      "cap":   run_cap();
      default: run_random();
    endcase
    repeat (10) @(negedge clk);
    check_errors_logged();

    $display("grants %0d and %0d, stored %0d and %0d", n_grant[0], n_grant[1], n_stored[0],
             n_stored[1]);
    $display("record only %0d, no ring %0d, no window %0d, full %0d, overwrite %0d", n_record_only,
             n_no_ring, n_no_win, n_full, n_overwrite);
    $display(
        "held cycles %0d and %0d; stale retirements %0d, swaps %0d, both ports retiring %0d cycles",
        n_held[0], n_held[1], n_stale_retire, n_swaps, n_dual_retire);
    $display("rings handed over %0d", n_port_moves);
    $display(
        "capture: stored %0d, trigger %0d (on the pulse's cycle %0d), end %0d, wraps %0d, locks %0d (rings 0, 1 and 3: %0d, %0d, %0d), frees %0d, passed %0d",
        n_cap_stored, n_trig_burst, n_pulse_on_grant, n_end_burst, n_seg_wrap, n_lock,
        n_lock_ring[0], n_lock_ring[1], n_lock_ring[3], n_free, n_cap_pass);

    // Each scenario must reach the cases it is for
    if (n_dual_retire == 0) begin
      fail("no cycle retired bursts of both ports");
    end
    if (n_inflight_seen == 0) begin
      fail("INFLIGHT never set");
    end
    case (test_name)
      "rate": begin
        if (n_stored[0] == 0 || n_stored[1] == 0 || n_no_ring == 0) begin
          fail("rate: a port stored nothing, or no no-ring grant");
        end
      end
      "held": begin
        if (n_held[0] == 0 || n_held[1] == 0 || n_swaps < 2) begin
          fail("held: a port was never held, or no commit completed");
        end
      end
      "owner": begin
        if (n_port_moves < 100) fail("owner: too few rings handed over");
      end
      "cap": begin
        if (n_lock_ring[0] < 5 || n_lock_ring[1] < 5 || n_lock_ring[3] < 5 || n_free < 5 ||
            n_pulse_on_grant == 0 || n_seg_wrap == 0 || n_overwrite == 0) begin
          fail("cap: a capture ring of a port never locked, or no free, wrap or overwrite");
        end
      end
      default: begin
        if (n_stored[0] == 0 || n_stored[1] == 0 || n_overwrite + n_full + n_held[0] == 0 ||
            n_port_moves == 0 || n_swaps == 0 || n_no_win == 0) begin
          fail("random: a port stored nothing, or a ring never filled, moved or left its window");
        end
      end
    endcase
    if (n_grant[0] < 1000 || n_grant[1] < 1000) begin
      fail($sformatf("only %0d and %0d grants", n_grant[0], n_grant[1]));
    end

    report_result();
  end

  initial watchdog();

endmodule
