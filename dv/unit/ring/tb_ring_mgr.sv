// ============================================================================
// tb_ring_mgr.sv : ring manager against a model of the ring decisions
// ============================================================================

module tb_ring_mgr #(
    parameter int unsigned PORT = 0
);

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned INFLIGHT = STASH_SLOTS;
  localparam int unsigned WATCHDOG = 400000;
  localparam longint LINES_MB = longint'(1) << LINES_MB_W;
  localparam int unsigned STALL_LIMIT = 8;

  // One granted burst waiting for its retirement
  typedef struct {
    bit stored;
    int ring;
    bit epoch;
    int win;
    int lines;
    int gen;
    int rec_gen;
    longint entries;
    longint rec_entries;
  } burst_t;

  logic                                          clk;
  logic                                          rst_n;
  int                                            errors;
  int                                            cycle;
  string                                         test_name;

  // DUT ports
  hly_ring_cfg_t  [      RINGS-1:0]              ring_cfg;
  hly_ring_ptr_t  [      RINGS-1:0]              ring_prod;
  logic           [      RINGS-1:0]              ring_cons_set;
  hly_ring_ptr_t  [      RINGS-1:0]              ring_cons;
  logic                                          snapshot;
  logic           [      RINGS-1:0][COUNT_W-1:0] ring_loss;
  hly_rec_cfg_t                                  rec_cfg;
  hly_ring_ptr_t                                 rec_prod;
  hly_win_table_t                                win_active;
  hly_win_table_t                                win_shadow;
  logic           [    WINDOWS-1:0]              win_changed;
  logic                                          commit_pending;
  logic                                          commit;
  logic                                          commit_done;
  logic           [    WINDOWS-1:0]              win_busy;
  logic                                          space_valid;
  hly_space_req_t                                space;
  logic                                          space_ready;
  hly_space_gnt_t                                space_gnt;
  logic                                          retire_valid;
  hly_retire_t                                   retire;
  logic                                          err_valid;
  hly_err_t                                      err;
  logic           [      RINGS-1:0]              ring_inflight;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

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
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  // The register unit's commit logic holds the swap on the busy mask
  logic cc_valid;
  logic cc_done_r;

  hly_regs_commit #(
      .COMMIT_HOLD(2)
  ) u_commit (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_shadow  (win_shadow),
      .i_commit  (commit),
      .i_win_busy(win_busy),
      .o_active  (win_active),
      .o_changed (win_changed),
      .o_pending (commit_pending),
      .o_done    (commit_done),
      .o_cc_valid(cc_valid),
      .o_cc_first(),
      .o_cc_last (),
      .i_cc_ready(1'b1),
      .i_cc_done (cc_done_r)
  );

  // The commit's clean of uncached windows, answered at once
  always_ff @(posedge clk) begin
    cc_done_r <= rst_n && cc_valid;
  end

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

  // ==========================================================================
  // Model
  // ==========================================================================

  hly_ring_ptr_t m_rsv                                                         [  RINGS];
  hly_ring_ptr_t m_vis                                                         [  RINGS];
  int            m_gen                                                         [  RINGS];
  bit            m_epoch                                                       [  RINGS];
  longint        m_loss                                                        [  RINGS];
  longint        m_snap                                                        [  RINGS];
  hly_ring_ptr_t m_cons                                                        [  RINGS];
  hly_ring_ptr_t m_rec_rsv;
  hly_ring_ptr_t m_rec_vis;
  hly_ring_ptr_t m_rec_cons;
  int            m_rec_gen;
  int            m_win_cnt                                                     [WINDOWS];
  burst_t        m_bursts                                                      [      $];
  pa_t           m_errs                                                        [      $];
  bit            m_en_prev                                                     [  RINGS];
  bit            m_rec_en_prev;
  bit            m_pending_prev;
  int            stall;
  int            last_cons_move                                                [  RINGS];

  // Outcome counts for the coverage check at the end
  int            n_grant;
  int            n_stored;
  int            n_record_only;
  int            n_no_ring;
  int            n_no_win;
  int            n_full;
  int            n_overwrite;
  int            n_backpressure;
  int            n_commit_hold;
  int            n_rec_full;
  int            n_stale_retire;
  int            n_swaps;

  function automatic longint entries_of(logic [RING_SIZE_W-1:0] size);
    return longint'(size) * LINES_MB;
  endfunction

  function automatic hly_ring_ptr_t ptr_of(longint pos, longint ring);
    hly_ring_ptr_t result;
    result.wrap = (pos >= ring);
    result.off  = PTR_OFF_W'(pos % ring);
    return result;
  endfunction

  function automatic longint pos_of(hly_ring_ptr_t ptr, longint ring);
    return longint'(ptr.off) + (ptr.wrap ? ring : 0);
  endfunction

  function automatic longint fill_of(hly_ring_ptr_t cons, hly_ring_ptr_t prod, longint ring);
    return (pos_of(prod, ring) - pos_of(cons, ring) + 2 * ring) % (2 * ring);
  endfunction

  function automatic hly_ring_ptr_t advance(hly_ring_ptr_t ptr, longint lines, longint ring);
    return ptr_of((pos_of(ptr, ring) + lines) % (2 * ring), ring);
  endfunction

  // Window of one MiB under a table, -1 for none
  function automatic int lookup(hly_win_table_t table_value, longint mb);
    for (int w = 0; w < WINDOWS; w++) begin
      if (table_value[w].en && longint'(table_value[w].base) <= mb &&
          mb <= longint'(table_value[w].limit)) begin
        return w;
      end
    end
    return -1;
  endfunction

  // Lowest enabled ring of a channel of the port, -1 for none
  function automatic int route_of(int channel);
    for (int r = 0; r < RINGS; r++) begin
      if (ring_cfg[r].en && ring_cfg[r].port == 1'(PORT) && ring_cfg[r].channel_map[channel]) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic bit hits_changed(int r);
    longint first;
    longint last;
    int     wins  [4];
    first   = longint'(ring_cfg[r].base);
    last    = first + longint'(ring_cfg[r].size) - 1;
    wins[0] = lookup(win_active, first);
    wins[1] = lookup(win_active, last);
    wins[2] = lookup(win_shadow, first);
    wins[3] = lookup(win_shadow, last);
    foreach (wins[k]) begin
      if (wins[k] >= 0 && win_changed[wins[k]]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Window that ring r lies in under the active table, -1 when it lies in none
  function automatic int ring_window(int r);
    longint first;
    longint last;
    int     w;
    first = longint'(ring_cfg[r].base);
    last  = first + longint'(ring_cfg[r].size) - 1;
    if (ring_cfg[r].size == 0 || last >= (longint'(1) << MB_W)) begin
      return -1;
    end
    w = lookup(win_active, first);
    if (w < 0 || lookup(win_active, last) != w) begin
      return -1;
    end
    if (!win_active[w].cacheable || win_active[w].mode != MODE_RING ||
        int'(win_active[w].ring) != r) begin
      return -1;
    end
    return w;
  endfunction

  function automatic bit rec_full();
    longint ring;
    ring = entries_of(rec_cfg.size);
    return (ring == 0) || (fill_of(m_rec_cons, m_rec_rsv, ring) >= ring);
  endfunction

  // Whether the model would grant the presented request now
  function automatic bit can_grant();
    int r;
    longint ring;
    if (!rec_cfg.en || rec_full()) begin
      return 1'b0;
    end
    if (!space.store) begin
      return 1'b1;
    end
    r = route_of(int'(space.channel));
    if (r < 0) begin
      return 1'b1;
    end
    if (commit_pending && hits_changed(r)) begin
      return 1'b0;
    end
    if (ring_window(r) < 0) begin
      return 1'b1;
    end
    ring = entries_of(ring_cfg[r].size);
    if (ring - fill_of(m_cons[r], m_rsv[r], ring) >= longint'(space.lines)) begin
      return 1'b1;
    end
    return ring_cfg[r].policy != POLICY_BACKPRESSURE;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Check one grant against the model and apply it
  task automatic model_grant();
    burst_t         burst;
    hly_space_gnt_t gnt;
    int             r;
    int             w;
    longint         ring;
    longint         free;
    longint         short_lines;
    la_t            rec_la;
    la_t            ring_la;
    pa_t            err_addr;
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
        rec_entries: entries_of(rec_cfg.size)
    };
    n_grant++;

    // Record slot
    if (!rec_cfg.en || rec_full()) begin
      fail("grant while the record ring is disabled or full");
    end
    rec_la = {rec_cfg.base, (LA_W - MB_W)'(0)} + la_t'(m_rec_rsv.off);
    if (gnt.rec_la != rec_la || gnt.rec_part != rec_cfg.part) begin
      fail($sformatf(
           "record slot %h part %0d, model %h part %0d",
           gnt.rec_la,
           gnt.rec_part,
           rec_la,
           rec_cfg.part
           ));
    end
    m_rec_rsv = advance(m_rec_rsv, 1, entries_of(rec_cfg.size));

    if (!space.store) begin
      n_record_only++;
      if (gnt.drop != DROP_NONE) begin
        fail($sformatf("record-only request dropped with %s", gnt.drop.name()));
      end
    end else begin
      r = route_of(int'(space.channel));
      if (r < 0) begin
        n_no_ring++;
        if (gnt.drop != DROP_NO_RING) begin
          fail($sformatf("channel %0d has no ring, grant %s", space.channel, gnt.drop.name()));
        end
      end else begin
        ring = entries_of(ring_cfg[r].size);
        if (commit_pending && m_pending_prev && hits_changed(r)) begin
          fail($sformatf("ring %0d granted while its window waits for a commit", r));
        end
        if (int'(gnt.ring) != r) begin
          fail($sformatf("ring %0d, model %0d", gnt.ring, r));
        end
        w = ring_window(r);
        free = ring - fill_of(m_cons[r], m_rsv[r], ring);
        if (w < 0) begin
          n_no_win++;
          err_addr = {ring_cfg[r].base, (PA_W - MB_W)'(0)} +
              pa_t'(longint'(m_rsv[r].off) * LINE_BYTES);
          m_errs.push_back(err_addr);
          if (gnt.drop != DROP_NO_WIN) begin
            fail($sformatf("ring %0d lies in no ring window, grant %s", r, gnt.drop.name()));
          end
        end else if (free >= longint'(space.lines) || ring_cfg[r].policy == POLICY_OVERWRITE) begin
          short_lines = (free >= longint'(space.lines)) ? 0 : longint'(space.lines) - free;
          ring_la = {
            MB_W'(longint'(ring_cfg[r].base) - longint'(win_active[w].base) +
                            longint'(win_active[w].remap)),
            (LA_W - MB_W)'(0)
          };
          if (gnt.drop != DROP_NONE || gnt.win != win_idx_t'(w) ||
              gnt.iso != win_active[w].iso || gnt.nt != win_active[w].nt ||
              gnt.part != win_active[w].part || gnt.epoch != m_epoch[r] ||
              gnt.off != m_rsv[r].off || longint'(gnt.entries) != ring ||
              gnt.ring_la != ring_la) begin
            fail($sformatf(
                 "stored grant ring %0d: drop %s win %0d off %0d entries %0d la %h epoch %0b, model win %0d off %0d entries %0d la %h epoch %0b",
                 r,
                 gnt.drop.name(),
                 gnt.win,
                 gnt.off,
                 gnt.entries,
                 gnt.ring_la,
                 gnt.epoch,
                 w,
                 m_rsv[r].off,
                 ring,
                 ring_la,
                 m_epoch[r]
                 ));
          end
          if (short_lines > 0) begin
            n_overwrite++;
            overwrite = 1'b1;
            m_cons[r] = advance(m_cons[r], short_lines, ring);
            m_loss[r] += short_lines;
            if (!ring_cons_set[r] || ring_cons[r] != m_cons[r]) begin
              fail($sformatf(
                   "overwrite of ring %0d: consumer set %0b to %h, model %h",
                   r,
                   ring_cons_set[r],
                   ring_cons[r],
                   m_cons[r]
                   ));
            end
          end
          n_stored++;
          m_rsv[r] = advance(m_rsv[r], longint'(space.lines), ring);
          m_win_cnt[w]++;
          burst.stored = 1'b1;
          burst.ring = r;
          burst.epoch = m_epoch[r];
          burst.win = w;
          burst.gen = m_gen[r];
          burst.entries = ring;
        end else if (ring_cfg[r].policy == POLICY_BACKPRESSURE) begin
          fail(
              $sformatf(
              "ring %0d backpressure burst of %0d lines granted with %0d free", r, space.lines, free
              ));
        end else begin
          n_full++;
          m_loss[r] += longint'(space.lines);
          if (gnt.drop != DROP_FULL) begin
            fail($sformatf("ring %0d full, grant %s", r, gnt.drop.name()));
          end
        end
      end
    end
    if ((ring_cons_set != '0) != overwrite) begin
      fail($sformatf("consumer set %b without an overwrite", ring_cons_set));
    end
    m_bursts.push_back(burst);
  endtask

  // Retirement of the oldest burst
  // A burst advances the visible pointers in the sizes of its grant, which
  // the rings may no longer have when it retires after a disable.
  task automatic model_retire(burst_t burst);
    if (burst.rec_gen == m_rec_gen) begin
      m_rec_vis = advance(m_rec_vis, 1, burst.rec_entries);
    end
    if (burst.stored) begin
      m_win_cnt[burst.win]--;
      if (burst.gen == m_gen[burst.ring]) begin
        m_vis[burst.ring] = advance(m_vis[burst.ring], longint'(burst.lines), burst.entries);
      end else begin
        n_stale_retire++;
      end
    end
  endtask

  // ==========================================================================
  // Cycle: model, consumers and stimulus in a fixed order at each edge
  // ==========================================================================

  bit traffic_on;

  task automatic model_cycle();
    // Snapshot takes the losses of earlier grants
    if (snapshot) begin
      m_snap = m_loss;
    end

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

    if (retire_valid) begin
      model_retire(m_bursts.pop_front());
    end

    // Enable edges, after the grant and retirement of the same cycle
    for (int r = 0; r < RINGS; r++) begin
      if (ring_cfg[r].en != m_en_prev[r]) begin
        stall = 0;
      end
      if (ring_cfg[r].en && !m_en_prev[r]) begin
        m_rsv[r] = '0;
        m_vis[r] = '0;
        m_gen[r]++;
        m_epoch[r] = !m_epoch[r];
      end
      m_en_prev[r] = ring_cfg[r].en;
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
        pa_t expected;
        expected = m_errs.pop_front();
        if (err.cause != ERR_STASH_NOWIN || err.src != ERR_SRC_W'(PORT ? ERR_SRC_STASH1 : ERR_SRC_STASH) ||
            err.addr != expected) begin
          fail($sformatf(
               "error %s source %0d address %h, model address %h",
               err.cause.name(),
               err.src,
               err.addr,
               expected
               ));
        end
      end
    end
  endtask

  // Consumers, and the consumer pointer the register unit keeps. The
  // overwrite move of the ring manager wins over a consumer write, and a
  // consumer writes at most every third cycle, as APB allows.
  task automatic consumers();
    longint ring;
    longint avail;
    longint step;
    for (int r = 0; r < RINGS; r++) begin
      ring = entries_of(ring_cfg[r].size);
      if (ring_cons_set[r]) begin
        ring_cfg[r].cons <= ring_cons[r];
        last_cons_move[r] = cycle;
      end else if (ring_cfg[r].en && m_en_prev[r] && cycle - last_cons_move[r] >= 3 &&
                   $urandom_range(
              99
          ) < cons_rate) begin
        avail = fill_of(m_cons[r], m_vis[r], ring);
        if (avail > 0) begin
          step = longint'($urandom_range(cons_step, 1));
          if (step > avail) begin
            step = avail;
          end
          m_cons[r] = advance(m_cons[r], step, ring);
          ring_cfg[r].cons <= m_cons[r];
          last_cons_move[r] = cycle;
        end
      end
    end
    if (rec_cfg.en && m_rec_en_prev && $urandom_range(99) < rec_cons_rate) begin
      ring  = entries_of(rec_cfg.size);
      avail = fill_of(m_rec_cons, m_rec_vis, ring);
      if (avail > 0) begin
        m_rec_cons =
            advance(m_rec_cons, longint'($urandom_range(int'(avail > 8 ? 8 : avail), 1)), ring);
        rec_cfg.cons <= m_rec_cons;
      end
    end
  endtask

  // Requests held until taken with at most INFLIGHT bursts open, and the
  // retirement of the oldest open burst
  task automatic stimulus();
    hly_space_req_t req;
    burst_t         burst;
    int             channel;
    if (!space_valid || space_ready) begin
      space_valid <= 1'b0;
      if (traffic_on && m_bursts.size() < INFLIGHT && $urandom_range(99) < req_rate) begin
        do begin
          channel = $urandom_range(PORT_CHANNELS - 1);
        end while (!chan_mask[channel]);
        req.store   = ($urandom_range(99) < store_rate);
        req.channel = PORT_CHAN_W'(channel);
        req.lines   = burst_lines_t'($urandom_range(4) == 0 ? 64 : $urandom_range(64, 1));
        if (one_line) begin
          req.lines = burst_lines_t'(1);
        end
        space_valid <= 1'b1;
        space       <= req;
      end
    end

    retire_valid <= 1'b0;
    if (m_bursts.size() > 0 && $urandom_range(99) < retire_rate) begin
      burst = m_bursts[0];
      retire_valid <= 1'b1;
      retire <= '{
          stored: burst.stored,
          ring: ring_t'(burst.ring),
          epoch: burst.epoch,
          win: win_idx_t'(burst.win),
          lines: burst_lines_t'(burst.lines)
      };
    end

    snapshot <= ($urandom_range(99) < 3);
  endtask

  // Visible pointers, sampled before the edge. They read 0 in the cycle of
  // an enable edge, ahead of the model's reset of them at the edge.
  task automatic check_producers();
    hly_ring_ptr_t expected;
    for (int r = 0; r < RINGS; r++) begin
      expected = (ring_cfg[r].en && !m_en_prev[r]) ? '0 : m_vis[r];
      if (ring_prod[r] != expected) begin
        fail($sformatf("ring %0d producer %h, model %h", r, ring_prod[r], expected));
      end
    end
    expected = (rec_cfg.en && !m_rec_en_prev) ? '0 : m_rec_vis;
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
      model_cycle();
      consumers();
      stimulus();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < RINGS; r++) begin
        if (ring_loss[r] != COUNT_W'(m_snap[r])) begin
          fail($sformatf("ring %0d loss %0d, model %0d", r, ring_loss[r], m_snap[r]));
        end
      end
      for (int w = 0; w < WINDOWS; w++) begin
        if (win_busy[w] != (m_win_cnt[w] != 0)) begin
          fail($sformatf("window %0d busy %0b, model count %0d", w, win_busy[w], m_win_cnt[w]));
        end
      end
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

  hly_win_table_t shadow_value;

  function automatic hly_win_t ring_win(int r, mb_t base, mb_t limit, mb_t remap);
    hly_win_t win;
    win           = '0;
    win.en        = 1'b1;
    win.cacheable = 1'b1;
    win.mode      = MODE_RING;
    win.ring      = ring_t'(r);
    win.iso       = 1'(r);
    win.nt        = 1'(r >> 1);
    win.part      = part_t'(r + 2);
    win.base      = base;
    win.limit     = limit;
    win.remap     = remap;
    return win;
  endfunction

  // Rings at 16 MiB steps, each in its own window with a remap
  task automatic set_ring(int r, bit en, logic [1:0] policy, logic [7:0] map,
                          logic [RING_SIZE_W-1:0] size);
    ring_cfg[r].en          = en;
    ring_cfg[r].policy      = hly_policy_e'(policy);
    ring_cfg[r].channel_map = map;
    ring_cfg[r].base        = mb_t'(16 * r + 64);
    ring_cfg[r].size        = size;
    ring_cfg[r].cons        = '0;
    ring_cfg[r].wmark       = '0;
    m_cons[r]               = '0;
  endtask

  task automatic commit_table(hly_win_table_t value);
    while (commit_pending) @(negedge clk);
    win_shadow = value;
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    @(negedge clk);
    while (commit_pending) @(negedge clk);
  endtask

  task automatic default_windows();
    for (int w = 0; w < WINDOWS; w++) begin
      shadow_value[w] = '0;
    end
    for (int r = 0; r < RINGS; r++) begin
      shadow_value[r] =
          ring_win(r, mb_t'(16 * r + 64), mb_t'(16 * r + 64 + 7), mb_t'(1000 + 16 * r));
    end
    shadow_value[15] = '{
        en: 1'b1,
        cacheable: 1'b1,
        mode: MODE_NORMAL,
        iso: 1'b0,
        part: '0,
        ring: '0,
        nt: 1'b0,
        discard: 1'b0,
        base: '0,
        limit: '1,
        remap: '0
    };
    commit_table(shadow_value);
  endtask

  task automatic reset_dut();
    rst_n      = 1'b0;
    commit     = 1'b0;
    traffic_on = 1'b0;
    win_shadow = '0;
    rec_cfg    = '{en: 1'b0, part: 3'd5, base: 20'h12345, size: 8'd1, cons: '0, wmark: '0};
    for (int r = 0; r < RINGS; r++) begin
      ring_cfg[r] = '{
          en: 1'b0,
          policy: POLICY_BACKPRESSURE,
          port: 1'(PORT),
          channel_map: '0,
          base: '0,
          size: 8'd1,
          cons: '0,
          wmark: '0
      };
      m_rsv[r] = '0;
      m_vis[r] = '0;
      m_gen[r] = 0;
      m_epoch[r] = 1'b0;
      m_loss[r] = 0;
      m_snap[r] = 0;
      m_cons[r] = '0;
      m_en_prev[r] = 1'b0;
      last_cons_move[r] = 0;
    end
    m_rec_rsv = '0;
    m_rec_vis = '0;
    m_rec_cons = '0;
    m_rec_gen = 0;
    m_rec_en_prev = 1'b0;
    m_pending_prev = 1'b0;
    stall = 0;
    for (int w = 0; w < WINDOWS; w++) begin
      m_win_cnt[w] = 0;
    end
    m_bursts.delete();
    m_errs.delete();
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    default_windows();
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
      set_ring(0, 1'b1, 2'(policy), 8'h0F, 8'd1);
      set_ring(1, 1'b1, 2'(policy), 8'hF0, 8'd2);
      chan_mask = 8'hFF;

      // Producer faster
      knobs(90, 95, 70, 20, 16, 60);
      traffic_on = 1'b1;
      repeat (9000) @(negedge clk);

      // Consumer faster
      knobs(60, 95, 70, 60, 96, 60);
      repeat (5000) @(negedge clk);
      drain();
      set_ring(0, 1'b0, 2'(policy), 8'h0F, 8'd1);
      set_ring(1, 1'b0, 2'(policy), 8'hF0, 8'd2);
      @(negedge clk);
    end
  endtask

  // Rings disabled and enabled again under traffic
  task automatic run_enable();
    for (int r = 0; r < 4; r++) begin
      set_ring(r, 1'b1, 2'(r), 8'(8'h3 << (2 * r)), 8'd1);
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
        ring_cfg[r].en = 1'b1;
        ring_cfg[r].cons = '0;
        m_cons[r] = '0;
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
        rec_cfg.en   = 1'b1;
        rec_cfg.cons = '0;
        m_rec_cons   = '0;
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
      set_ring(r, 1'b1, 2'd1, 8'(8'h0F << (4 * r)), 8'd2);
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
        rec_cfg.en   = 1'b1;
        rec_cfg.cons = '0;
        m_rec_cons   = '0;
      end
      ring_cfg[r].en   = 1'b1;
      ring_cfg[r].cons = '0;
      m_cons[r]        = '0;
    end
    drain();

    // Record ring of 2 MiB filled past its first MiB, then shrunk with
    // records open
    rec_cfg.en = 1'b0;
    @(negedge clk);
    rec_cfg.size = 8'd2;
    @(negedge clk);
    rec_cfg.en   = 1'b1;
    rec_cfg.cons = '0;
    m_rec_cons   = '0;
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
    rec_cfg.en   = 1'b1;
    rec_cfg.cons = '0;
    m_rec_cons   = '0;
    drain();

    for (int r = 0; r < 2; r++) begin
      set_ring(r, 1'b0, 2'd0, 8'h00, 8'd1);
    end
    rec_cfg.en   = 1'b0;
    @(negedge clk);
    rec_cfg.size = 8'd1;
  endtask

  // Commits that move, break and restore ring windows under traffic
  task automatic run_commit();
    hly_win_table_t table_value;
    for (int r = 0; r < 4; r++) begin
      set_ring(r, 1'b1, 2'd1, 8'(8'h3 << (2 * r)), 8'(r + 1));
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
    set_ring(0, 1'b1, 2'd2, 8'h03, 8'd1);
    set_ring(1, 1'b1, 2'd1, 8'h0C, 8'd12);
    set_ring(2, 1'b1, 2'd0, 8'h30, 8'd1);
    set_ring(3, 1'b1, 2'd1, 8'h00, 8'd1);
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
    ring_cfg[0].en = 1'b1;
    ring_cfg[0].cons = '0;
    ring_cfg[1].en = 1'b1;
    ring_cfg[1].cons = '0;
    m_cons[0] = '0;
    m_cons[1] = '0;
    traffic_on = 1'b1;
    repeat (1000) @(negedge clk);
    drain();
    for (int r = 0; r < 4; r++) begin
      set_ring(r, 1'b0, 2'd0, 8'h00, 8'd1);
    end
    default_windows();
  endtask

  // Record ring full: its consumer stops, then catches up
  task automatic run_rec_full();
    set_ring(0, 1'b1, 2'd1, 8'hFF, 8'd1);
    chan_mask = 8'hFF;
    knobs(95, 50, 80, 60, 64, 0);
    traffic_on = 1'b1;
    repeat (36000) @(negedge clk);
    knobs(95, 50, 80, 60, 64, 90);
    repeat (6000) @(negedge clk);
    drain();
    set_ring(0, 1'b0, 2'd1, 8'hFF, 8'd1);
  endtask

  // One-line bursts offered back to back are granted every second cycle
  task automatic run_throughput();
    int start_grants;
    int start_cycle;
    set_ring(0, 1'b1, 2'd1, 8'h0F, 8'd1);
    set_ring(1, 1'b1, 2'd2, 8'h30, 8'd1);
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

  // Everything at once
  task automatic run_random();
    // A quarter of the rings belong to the idle port, and no burst may reach them
    for (int r = 0; r < RINGS; r++) begin
      set_ring(r, 1'($urandom_range(1)), 2'($urandom()), 8'($urandom()), 8'($urandom_range(2, 1)));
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
    errors = 0;
    n_grant = 0;
    n_stored = 0;
    n_record_only = 0;
    n_no_ring = 0;
    n_no_win = 0;
    n_full = 0;
    n_overwrite = 0;
    n_backpressure = 0;
    n_commit_hold = 0;
    n_rec_full = 0;
    n_stale_retire = 0;
    n_swaps = 0;
    chan_mask = 8'hFF;
    one_line = 0;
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
      default:    run_random();
    endcase
    repeat (10) @(negedge clk);
    if (m_errs.size() != 0) begin
      fail($sformatf("%0d no-window errors never logged", m_errs.size()));
    end

    $display(
        "grants %0d: stored %0d, record only %0d, no ring %0d, no window %0d, full %0d, overwrite %0d",
        n_grant, n_stored, n_record_only, n_no_ring, n_no_win, n_full, n_overwrite);
    $display(
        "waits: backpressure %0d, commit %0d, record ring %0d; stale retirements %0d, swaps %0d",
        n_backpressure, n_commit_hold, n_rec_full, n_stale_retire, n_swaps);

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
      default: begin
        if (n_stored == 0 || n_overwrite + n_full + n_backpressure == 0) begin
          fail("random: nothing stored or no ring filled");
        end
      end
    endcase
    if (n_grant < 1000) begin
      fail($sformatf("only %0d grants", n_grant));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
