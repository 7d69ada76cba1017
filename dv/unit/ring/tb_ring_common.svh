// ============================================================================
// tb_ring_common.svh : ring model shared by the ring manager testbenches
// ============================================================================

localparam int unsigned INFLIGHT = STASH_SLOTS;
localparam longint LINES_MB = longint'(1) << LINES_MB_W;

// One granted burst waiting for its retirement
typedef struct {
  bit     stored;
  int     ring;
  bit     epoch;
  int     win;
  int     lines;
  int     gen;
  int     rec_gen;
  longint entries;
  longint rec_entries;
  bit     cap;
  int     seg;
  bit     end_burst;
} burst_t;

// No-window error expected in the log
typedef struct {
  pa_t addr;
  int  src;
} nowin_t;

logic                                      clk;
logic                                      rst_n;
int                                        errors;
int                                        cycle;
string                                     test_name;

// DUT ports of the rings, windows and error log
hly_ring_cfg_t  [  RINGS-1:0]              ring_cfg;
hly_ring_ptr_t  [  RINGS-1:0]              ring_prod;
logic           [  RINGS-1:0]              ring_cons_set;
hly_ring_ptr_t  [  RINGS-1:0]              ring_cons;
logic           [  RINGS-1:0]              ring_inflight;
logic                                      snapshot;
logic           [  RINGS-1:0][COUNT_W-1:0] ring_loss;
hly_win_table_t                            win_active;
hly_win_table_t                            win_shadow;
logic           [WINDOWS-1:0]              win_changed;
logic                                      commit_pending;
logic                                      commit;
logic                                      commit_done;
logic           [WINDOWS-1:0]              win_busy;
logic                                      err_valid;
hly_err_t                                  err;

// DUT ports of trigger capture
hly_cap_cfg_t    [  RINGS-1:0]             cap_cfg;
logic            [  RINGS-1:0]             cap_trigger;
seg_mask_t       [  RINGS-1:0]             cap_free;
hly_cap_status_t [  RINGS-1:0]             cap_status;
logic            [  RINGS-1:0]             cap_lock;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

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

// ============================================================================
// Ring model
// ============================================================================

bit            traffic_on;

hly_ring_ptr_t m_rsv         [  RINGS];
hly_ring_ptr_t m_vis         [  RINGS];
int            m_gen         [  RINGS];
bit            m_epoch       [  RINGS];
longint        m_loss        [  RINGS];
longint        m_snap        [  RINGS];
hly_ring_ptr_t m_cons        [  RINGS];
bit            m_en_prev     [  RINGS];
int            last_cons_move[  RINGS];
int            m_win_cnt     [WINDOWS];
nowin_t        m_errs        [      $];
bit            m_pending_prev;

// Capture model: trigger state, segments, post-trigger lines and lock pulses due
int            m_cap_state   [  RINGS];
int            m_active      [  RINGS];
int            m_reserved    [  RINGS];
int            m_closing     [  RINGS];
int            m_locked      [  RINGS];
longint        m_post_count  [  RINGS];
bit            m_lock_due    [  RINGS];

// Outcome counts of both testbenches
int            n_record_only;
int            n_no_ring;
int            n_no_win;
int            n_full;
int            n_overwrite;
int            n_stale_retire;
int            n_swaps;
int            n_cap_stored;
int            n_trig_burst;
int            n_end_burst;
int            n_trig_end_burst;
int            n_seg_wrap;
int            n_seg_change;
int            n_lock;
int            n_free;
int            n_closing;
int            n_cap_refused;
int            n_cap_pass;
int            n_pulse_on_grant;
int            n_lock_ring[RINGS];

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

function automatic int src_of(int p);
  return (p == 0) ? ERR_SRC_STASH : ERR_SRC_STASH1;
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

// Lowest enabled ring of a port's channel, -1 for none
function automatic int route_of(int p, int channel);
  for (int r = 0; r < RINGS; r++) begin
    if (ring_cfg[r].en && int'(ring_cfg[r].port) == p && ring_cfg[r].channel_map[channel]) begin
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

// ============================================================================
// Capture model
// ============================================================================

// Lines of one segment of ring r: RING_SIZE x 16,384 / 2^LOG2_SEGS
function automatic longint seg_lines_of(int r);
  return entries_of(ring_cfg[r].size) / (longint'(1) << cap_cfg[r].log2_segs);
endfunction

function automatic int segs_of(int r);
  return 1 << cap_cfg[r].log2_segs;
endfunction

// First free segment after the active one in ring order, -1 for none
function automatic int first_free_seg(int r);
  int seg;
  for (int step = 1; step < segs_of(r); step++) begin
    seg = (m_active[r] + step) % segs_of(r);
    if (!m_locked[r][seg] && !(m_cap_state[r] == 3 && seg == m_closing[r]) &&
        !((m_cap_state[r] == 1 || m_cap_state[r] == 2) && seg == m_reserved[r])) begin
      return seg;
    end
  end
  return -1;
endfunction

// The register unit's check of a trigger write in its first access cycle
function automatic bit trigger_accepted(int r);
  return ring_cfg[r].en && ring_cfg[r].policy == POLICY_CAPTURE && m_cap_state[r] == 0 &&
      first_free_seg(r) >= 0;
endfunction

// Trigger pulse of this cycle: the trigger opens and reserves a segment
task automatic cap_pulses();
  for (int r = 0; r < RINGS; r++) begin
    if (cap_trigger[r]) begin
      if (m_cap_state[r] != 0 || first_free_seg(r) < 0) begin
        fail($sformatf("ring %0d trigger pulse in state %0d", r, m_cap_state[r]));
      end
      m_reserved[r]  = first_free_seg(r);
      m_cap_state[r] = 1;
    end
  end
endtask

// Frees of this cycle take the segments locked now, before any lock of this
// cycle's retirements
task automatic cap_frees();
  for (int r = 0; r < RINGS; r++) begin
    if ((m_locked[r] & int'(cap_free[r])) != 0) begin
      n_free++;
    end
    m_locked[r] &= ~int'(cap_free[r]);
  end
endtask

// Grant of a stored burst in capture ring r
task automatic grant_capture(string who, int r, int lines, hly_space_gnt_t gnt,
                             inout burst_t burst);
  longint seg_lines;
  longint base;
  longint rel;
  bit     trig;
  bit     last;

  seg_lines = seg_lines_of(r);
  base = longint'(m_active[r]) * seg_lines;
  n_cap_stored++;

  // Trigger and end burst
  trig = 1'b0;
  last = 1'b0;
  if (m_cap_state[r] == 1) begin
    trig = 1'b1;
    m_post_count[r] = lines;
    m_cap_state[r] = 2;
    last = (m_post_count[r] >= longint'(cap_cfg[r].post));
  end else if (m_cap_state[r] == 2) begin
    m_post_count[r] += lines;
    last = (m_post_count[r] >= longint'(cap_cfg[r].post));
  end
  if (gnt.off != PTR_OFF_W'(m_rsv[r].off) || longint'(gnt.entries) != seg_lines ||
      int'(gnt.seg) != m_active[r] || longint'(gnt.seg_base) != base ||
      gnt.trig_burst != trig || gnt.end_burst != last) begin
    fail($sformatf(
         "%scapture grant ring %0d: off %0d entries %0d seg %0d base %0d trig %0b end %0b, model off %0d entries %0d seg %0d base %0d trig %0b end %0b",
         who, r, gnt.off, gnt.entries, gnt.seg, gnt.seg_base, gnt.trig_burst, gnt.end_burst,
         m_rsv[r].off, seg_lines, m_active[r], base, trig, last));
  end
  n_trig_burst += int'(trig);
  n_pulse_on_grant += int'(trig && cap_trigger[r]);
  n_end_burst += int'(last);
  n_trig_end_burst += int'(trig && last);

  burst.cap = 1'b1;
  burst.seg = m_active[r];
  burst.end_burst = last;
  burst.entries = seg_lines;

  // Placement wraps at the segment's end, and the end burst moves the
  // reserved pointer to the first line of the reserved segment
  rel = longint'(m_rsv[r].off) - base + lines;
  if (rel >= seg_lines) begin
    rel -= seg_lines;
    m_rsv[r].wrap = !m_rsv[r].wrap;
    n_seg_wrap++;
  end
  m_rsv[r].off = PTR_OFF_W'(base + rel);
  if (last) begin
    m_closing[r]   = m_active[r];
    m_active[r]    = m_reserved[r];
    m_cap_state[r] = 3;
    m_rsv[r].off   = PTR_OFF_W'(longint'(m_active[r]) * seg_lines);
    n_seg_change++;
  end
endtask

// Visible pointer of a capture ring at a retirement. A burst of another
// segment than the pointer's moves it to that segment's first line plus the
// burst's lines.
task automatic retire_capture(burst_t burst);
  longint base;
  longint rel;
  int     r;
  r = burst.ring;
  base = longint'(burst.seg) * burst.entries;
  if (longint'(m_vis[r].off) / burst.entries == longint'(burst.seg)) begin
    rel = longint'(m_vis[r].off) - base + burst.lines;
    if (rel >= burst.entries) begin
      rel -= burst.entries;
      m_vis[r].wrap = !m_vis[r].wrap;
    end
    m_vis[r].off = PTR_OFF_W'(base + rel);
  end else begin
    m_vis[r].off = PTR_OFF_W'(base + burst.lines);
  end

  // The end burst's retirement locks the closing segment in the next cycle
  if (burst.end_burst) begin
    if (m_cap_state[r] != 3) begin
      fail($sformatf("ring %0d end burst retired in state %0d", r, m_cap_state[r]));
    end
    m_locked[r][m_closing[r]] = 1'b1;
    m_cap_state[r] = 0;
    m_lock_due[r] = 1'b1;
    n_lock++;
    n_lock_ring[r]++;
  end
endtask

// Enable edge: segment 0 active, nothing locked or closing and no trigger
task automatic cap_enable_edge(int r);
  m_cap_state[r] = 0;
  m_active[r]    = 0;
  m_reserved[r]  = 0;
  m_closing[r]   = 0;
  m_locked[r]    = 0;
  if (m_lock_due[r]) begin
    m_lock_due[r] = 1'b0;
    n_lock--;
    n_lock_ring[r]--;
    n_cap_pass++;
  end
endtask

// Status and lock pulses against the model, sampled before the edge
task automatic check_capture();
  hly_cap_status_t expected;
  for (int r = 0; r < RINGS; r++) begin
    expected.state    = hly_cap_state_e'(m_cap_state[r]);
    expected.active   = seg_t'(m_active[r]);
    expected.reserved = (m_cap_state[r] == 1 || m_cap_state[r] == 2) ? seg_t'(m_reserved[r]) : '0;
    expected.closing  = (m_cap_state[r] == 3) ? seg_t'(m_closing[r]) : '0;
    expected.locked   = seg_mask_t'(m_locked[r]);
    if (cap_status[r] != expected) begin
      fail($sformatf(
           "ring %0d capture status state %0d active %0d reserved %0d closing %0d locked %h, model %0d %0d %0d %0d %h",
           r, cap_status[r].state, cap_status[r].active, cap_status[r].reserved,
           cap_status[r].closing, cap_status[r].locked, expected.state, expected.active,
           expected.reserved, expected.closing, expected.locked));
    end
    if (cap_lock[r] != m_lock_due[r]) begin
      fail($sformatf("ring %0d lock pulse %0b, model %0b", r, cap_lock[r], m_lock_due[r]));
    end
    m_lock_due[r] = 1'b0;
    n_closing += int'(m_cap_state[r] == 3);
  end
endtask

// Register writes of capture, one APB transfer at a time: a trigger or a free
// is checked in its first access cycle T and reaches the ring manager in T+1
int cap_rate;  // per mille of cycles a trigger is written
int free_rate;  // per mille of cycles a free is written
int apb_last;
int trig_wait[RINGS];
seg_mask_t free_wait[RINGS];

task automatic cap_stimulus();
  cap_trigger <= '0;
  cap_free    <= '0;
  for (int r = 0; r < RINGS; r++) begin
    if (trig_wait[r] != 0) begin
      cap_trigger[r] <= 1'b1;
      trig_wait[r] = 0;
    end
    if (free_wait[r] != '0) begin
      cap_free[r] <= free_wait[r];
      free_wait[r] = '0;
    end
  end
  if (cycle - apb_last >= 3) begin
    int r;
    r = $urandom_range(RINGS - 1);
    if ($urandom_range(999) < cap_rate) begin
      apb_last = cycle;
      if (trigger_accepted(r)) begin
        trig_wait[r] = 1;
      end else begin
        n_cap_refused++;
      end
    end else if ($urandom_range(999) < free_rate) begin
      apb_last = cycle;
      // Locked segments mostly, with bits of other segments that are ignored
      free_wait[r] = seg_mask_t'(m_locked[r]) & seg_mask_t'($urandom());
      if ($urandom_range(3) == 0) begin
        free_wait[r] |= seg_mask_t'($urandom());
      end
    end
  end
endtask

// Whether the model would grant a store of this many lines routed to ring r
function automatic bit store_grantable(int r, longint lines);
  longint ring;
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
  if (ring - fill_of(m_cons[r], m_rsv[r], ring) >= lines) begin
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

// ============================================================================
// Grant and retirement checks
// ============================================================================

task automatic check_rec_slot(string who, hly_space_gnt_t gnt, mb_t base, part_t part,
                              hly_ring_ptr_t rsv);
  la_t rec_la;
  rec_la = {base, (LA_W - MB_W)'(0)} + la_t'(rsv.off);
  if (gnt.rec_la != rec_la || gnt.rec_part != part) begin
    fail($sformatf(
         "%srecord slot %h part %0d, model %h part %0d", who, gnt.rec_la, gnt.rec_part, rec_la, part
         ));
  end
endtask

// Store of port p routed to ring r: check the grant against the model and
// apply it. The prefix who names the port in messages.
task automatic grant_ring(string who, int p, int r, int lines, hly_space_gnt_t gnt,
                          inout burst_t burst, inout bit overwrite);
  int     w;
  longint ring;
  longint free;
  longint short_lines;
  la_t    ring_la;

  ring = entries_of(ring_cfg[r].size);
  if (commit_pending && m_pending_prev && hits_changed(r)) begin
    fail($sformatf("%sring %0d granted while its window waits for a commit", who, r));
  end
  if (int'(gnt.ring) != r) begin
    fail($sformatf("%sring %0d, model %0d", who, gnt.ring, r));
  end
  w = ring_window(r);
  free = ring - fill_of(m_cons[r], m_rsv[r], ring);

  // No window
  if (w < 0) begin
    n_no_win++;
    m_errs.push_back('{
                     addr: {ring_cfg[r].base, (PA_W - MB_W)'(0)} +
                         pa_t'(longint'(m_rsv[r].off) * LINE_BYTES),
                     src: src_of(p)});
    if (gnt.drop != DROP_NO_WIN) begin
      fail($sformatf("ring %0d lies in no ring window, grant %s", r, gnt.drop.name()));
    end

    // Capture: stored without reading free space
  end else if (ring_cfg[r].policy == POLICY_CAPTURE) begin
    ring_la = {
      MB_W'(longint'(ring_cfg[r].base) - longint'(win_active[w].base) +
                      longint'(win_active[w].remap)),
      (LA_W - MB_W)'(0)
    };
    if (gnt.drop != DROP_NONE || gnt.win != win_idx_t'(w) ||
        gnt.iso != win_active[w].iso || gnt.nt != win_active[w].nt ||
        gnt.part != win_active[w].part || gnt.epoch != m_epoch[r] || gnt.ring_la != ring_la) begin
      fail($sformatf("%scapture grant ring %0d: drop %s win %0d la %h, model win %0d la %h", who,
                     r, gnt.drop.name(), gnt.win, gnt.ring_la, w, ring_la));
    end
    grant_capture(who, r, lines, gnt, burst);
    m_win_cnt[w]++;
    burst.stored = 1'b1;
    burst.ring = r;
    burst.epoch = m_epoch[r];
    burst.win = w;
    burst.gen = m_gen[r];

    // Stored, with an overwrite where the ring is short
  end else if (free >= longint'(lines) || ring_cfg[r].policy == POLICY_OVERWRITE) begin
    short_lines = (free >= longint'(lines)) ? 0 : longint'(lines) - free;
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
           "%sstored grant ring %0d: drop %s win %0d off %0d entries %0d la %h epoch %0b, model win %0d off %0d entries %0d la %h epoch %0b",
           who,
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
    m_rsv[r] = advance(m_rsv[r], longint'(lines), ring);
    m_win_cnt[w]++;
    burst.stored = 1'b1;
    burst.ring = r;
    burst.epoch = m_epoch[r];
    burst.win = w;
    burst.gen = m_gen[r];
    burst.entries = ring;

    // Full
  end else if (ring_cfg[r].policy == POLICY_BACKPRESSURE) begin
    fail($sformatf(
         "%sring %0d backpressure burst of %0d lines granted with %0d free", who, r, lines, free));
  end else begin
    n_full++;
    m_loss[r] += longint'(lines);
    if (gnt.drop != DROP_FULL) begin
      fail($sformatf("ring %0d full, grant %s", r, gnt.drop.name()));
    end
  end
endtask

// Retirement of a stored burst. A burst advances the visible pointer in the
// size of its grant, which the ring may no longer have when it retires after
// a disable.
task automatic retire_ring(burst_t burst);
  m_win_cnt[burst.win]--;
  if (burst.gen == m_gen[burst.ring] && burst.cap) begin
    retire_capture(burst);
  end else if (burst.gen == m_gen[burst.ring]) begin
    m_vis[burst.ring] = advance(m_vis[burst.ring], longint'(burst.lines), burst.entries);
  end else begin
    n_stale_retire++;
    n_cap_pass += int'(burst.end_burst);
  end
endtask

// Enable edge of ring r, after the grant and retirements of the same cycle
task automatic ring_enable_edge(int r);
  if (ring_cfg[r].en && !m_en_prev[r]) begin
    m_rsv[r] = '0;
    m_vis[r] = '0;
    m_gen[r]++;
    m_epoch[r] = !m_epoch[r];
    cap_enable_edge(r);
  end
  m_en_prev[r] = ring_cfg[r].en;
endtask

// ============================================================================
// Consumers and stimulus
// ============================================================================

// Consumer of ring r, and the consumer pointer the register unit keeps. The
// overwrite move of the ring manager wins over a consumer write, and a
// consumer writes at most every third cycle, as APB allows.
task automatic consume_ring(int r, int rate, int max_step);
  longint ring;
  longint avail;
  longint step;
  ring = entries_of(ring_cfg[r].size);
  if (ring_cons_set[r]) begin
    ring_cfg[r].cons <= ring_cons[r];
    last_cons_move[r] = cycle;
  end else if (ring_cfg[r].en && m_en_prev[r] && cycle - last_cons_move[r] >= 3 &&
               $urandom_range(
      99
  ) < rate) begin
    avail = fill_of(m_cons[r], m_vis[r], ring);
    if (avail > 0) begin
      step = longint'($urandom_range(max_step, 1));
      if (step > avail) begin
        step = avail;
      end
      m_cons[r] = advance(m_cons[r], step, ring);
      ring_cfg[r].cons <= m_cons[r];
      last_cons_move[r] = cycle;
    end
  end
endtask

// Record consumer move of up to eight lines, 0 when there is nothing to take
function automatic bit rec_consume(inout hly_ring_ptr_t cons, input hly_ring_ptr_t vis,
                                   input logic [RING_SIZE_W-1:0] size);
  longint ring;
  longint avail;
  ring  = entries_of(size);
  avail = fill_of(cons, vis, ring);
  if (avail > 0) begin
    cons = advance(cons, longint'($urandom_range(int'(avail > 8 ? 8 : avail), 1)), ring);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Random request on the channels of a mask
function automatic hly_space_req_t new_request(int mask, int store_pct);
  hly_space_req_t req;
  int             channel;
  do begin
    channel = $urandom_range(PORT_CHANNELS - 1);
  end while (!mask[channel]);
  req.store   = ($urandom_range(99) < store_pct);
  req.channel = PORT_CHAN_W'(channel);
  req.lines   = burst_lines_t'($urandom_range(4) == 0 ? 64 : $urandom_range(64, 1));
  return req;
endfunction

function automatic hly_retire_t retire_of(burst_t burst);
  return '{
      stored: burst.stored,
      ring: ring_t'(burst.ring),
      epoch: burst.epoch,
      win: win_idx_t'(burst.win),
      lines: burst_lines_t'(burst.lines),
      seg: seg_t'(burst.seg),
      end_burst: burst.end_burst
  };
endfunction

// ============================================================================
// Pointer, loss and window checks
// ============================================================================

// Visible pointers, sampled before the edge. They read 0 in the cycle of
// an enable edge, ahead of the model's reset of them at the edge.
function automatic hly_ring_ptr_t prod_expected(bit en, bit en_prev, hly_ring_ptr_t vis);
  return (en && !en_prev) ? '0 : vis;
endfunction

task automatic check_ring_producers();
  hly_ring_ptr_t expected;
  for (int r = 0; r < RINGS; r++) begin
    expected = prod_expected(ring_cfg[r].en, m_en_prev[r], m_vis[r]);
    if (ring_prod[r] != expected) begin
      fail($sformatf("ring %0d producer %h, model %h", r, ring_prod[r], expected));
    end
  end
endtask

// Losses and window counts after each edge
task automatic check_losses_and_windows();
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
endtask

// ============================================================================
// Configuration
// ============================================================================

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
                        logic [RING_SIZE_W-1:0] size, int port);
  ring_cfg[r].en          = en;
  ring_cfg[r].policy      = hly_policy_e'(policy);
  ring_cfg[r].port        = 1'(port);
  ring_cfg[r].channel_map = map;
  ring_cfg[r].base        = mb_t'(16 * r + 64);
  ring_cfg[r].size        = size;
  ring_cfg[r].cons        = '0;
  ring_cfg[r].wmark       = '0;
  m_cons[r]               = '0;
  cap_cfg[r]              = CAP_CFG_RESET;
endtask

task automatic enable_ring(int r);
  ring_cfg[r].en   = 1'b1;
  ring_cfg[r].cons = '0;
  m_cons[r]        = '0;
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

// ============================================================================
// Reset and end of test
// ============================================================================

// Rings off and owned by a port, and the ring model cleared
task automatic reset_rings(int port);
  rst_n      = 1'b0;
  commit     = 1'b0;
  traffic_on = 1'b0;
  win_shadow = '0;
  for (int r = 0; r < RINGS; r++) begin
    ring_cfg[r] = '{
        en: 1'b0,
        policy: POLICY_BACKPRESSURE,
        port: 1'(port),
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
    cap_cfg[r] = CAP_CFG_RESET;
    m_cap_state[r] = 0;
    m_active[r] = 0;
    m_reserved[r] = 0;
    m_closing[r] = 0;
    m_locked[r] = 0;
    m_post_count[r] = 0;
    m_lock_due[r] = 1'b0;
    trig_wait[r] = 0;
    free_wait[r] = '0;
  end
  cap_trigger = '0;
  cap_free = '0;
  cap_rate = 0;
  free_rate = 0;
  apb_last = 0;
  m_pending_prev = 1'b0;
  for (int w = 0; w < WINDOWS; w++) begin
    m_win_cnt[w] = 0;
  end
  m_errs.delete();
endtask

task automatic release_reset();
  repeat (5) @(negedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  default_windows();
endtask

task automatic clear_counts();
  errors = 0;
  n_record_only = 0;
  n_no_ring = 0;
  n_no_win = 0;
  n_full = 0;
  n_overwrite = 0;
  n_stale_retire = 0;
  n_swaps = 0;
  n_cap_stored = 0;
  n_trig_burst = 0;
  n_end_burst = 0;
  n_trig_end_burst = 0;
  n_seg_wrap = 0;
  n_seg_change = 0;
  n_lock = 0;
  n_free = 0;
  n_closing = 0;
  n_cap_refused = 0;
  n_cap_pass = 0;
  n_pulse_on_grant = 0;
  n_lock_ring = '{default: 0};
endtask

task automatic check_errors_logged();
  if (m_errs.size() != 0) begin
    fail($sformatf("%0d no-window errors never logged", m_errs.size()));
  end
endtask

task automatic watchdog();
  #(10 * WATCHDOG);
  $display("TEST FAILED: watchdog");
  $fatal(1);
endtask

task automatic report_result();
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1);
  end
  $finish;
endtask
