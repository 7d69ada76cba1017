// ============================================================================
// stash2_share.svh : spilling stash ports beside fills, full write-back
// ============================================================================

// Memory answers one write burst every B_GAP cycles (8) on each port, so the
// write-back buffers stay full while both rings spill. Host read fills and
// the visits of a commit's clean then wait for write-back entries beside
// stash writes that have waited.

// ----------------------------------------------------------------------------
// Address plan
// ----------------------------------------------------------------------------

localparam int          SHARE_WIN_SCRATCH  = 8;
localparam int          SHARE_SCRATCH_PART = 4;
localparam logic [19:0] SHARE_SCRATCH_MB   = 20'h030;
localparam int          SHARE_RING_MBS     = 2;

// Rings and host reads share ways 0 to 11, so host fills evict dirty ring
// lines. The records and the scratch lines keep ways of their own.
localparam logic [31:0] SHARE_MASK_RING    = 32'h0000_0FFF;
localparam logic [31:0] SHARE_MASK_REC     = 32'h0000_3000;
localparam logic [31:0] SHARE_MASK_SCRATCH = 32'h0000_C000;

// Scratch lines fill the two scratch ways of every set of the test build
localparam int          SHARE_SCRATCH_LINES = 1024;

localparam int          SHARE_HOST_LIMIT = 4000;

// ----------------------------------------------------------------------------
// Slowed write responses
// ----------------------------------------------------------------------------

bit share_throttle_on = 1'b0;

// Both memory BFMs hold every B and release one cycle in `gap`
task automatic share_throttle(int gap);
  while (share_throttle_on) begin
    g_mem[0].u_mem.set_wr_hold(1'b1);
    g_mem[1].u_mem.set_wr_hold(1'b1);
    wait_cycles(gap - 1);
    g_mem[0].u_mem.set_wr_hold(1'b0);
    g_mem[1].u_mem.set_wr_hold(1'b0);
    wait_cycles(1);
  end
  g_mem[0].u_mem.clear_holds();
  g_mem[1].u_mem.clear_holds();
endtask

// ----------------------------------------------------------------------------
// Host traffic
// ----------------------------------------------------------------------------

bit share_hosts_on = 1'b0;

// A read that starves fails the run when it passes the bound, not at the end
task automatic share_host_watch();
  longint age;
  while (share_hosts_on) begin
    wait_cycles(250);
    foreach (st_host_txns[i]) begin
      if (st_host_txns[i].done || st_host_txns[i].t_addr <= 0) continue;
      age = cycle - st_host_txns[i].t_addr;
      if (age > SHARE_HOST_LIMIT) begin
        tb_fail($sformatf("stash2 share: host read at 0x%010h open for %0d cycles",
                          st_host_txns[i].addr, age));
        return;
      end
    end
  end
endtask

// Single-line reads of the host window, most of which miss
task automatic share_hosts_start(int gap);
  share_hosts_on = 1'b1;
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    fork
      while (share_hosts_on) begin
        st_host_traffic(host, 1, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hF_FFFF, 1, gap);
      end
    join_none
  end
  fork
    share_host_watch();
  join_none
endtask

// ----------------------------------------------------------------------------
// Progress
// ----------------------------------------------------------------------------

function automatic int share_scratch_written(hly_axi_txn scratch[SHARE_SCRATCH_LINES],
                                             addr_t xlated);
  int count = 0;
  for (int line = 0; line < SHARE_SCRATCH_LINES; line++) begin
    if (hly_mem_img_pkg::mem_read_line(xlated + addr_t'(64 * line)) ===
        {scratch[line].wdata[1], scratch[line].wdata[0]})
      count++;
  end
  return count;
endfunction

// Host reads done, the worst of them and the oldest still open
function automatic void share_host_progress(string what);
  int     done_count;
  int     open_count = 0;
  longint worst;
  longint oldest = 0;
  worst = st_host_worst(done_count);
  foreach (st_host_txns[i]) begin
    if (st_host_txns[i].done || st_host_txns[i].t_addr <= 0) continue;
    open_count++;
    if (cycle - st_host_txns[i].t_addr > oldest) oldest = cycle - st_host_txns[i].t_addr;
  end
  $display("%s at cycle %0d: %0d host reads done (worst %0d), %0d open (oldest %0d)", what, cycle,
           done_count, worst, open_count, oldest);
  $display("%s at cycle %0d: memory writes %0d and %0d", what, cycle, g_mem[0].u_mem.wr_count,
           g_mem[1].u_mem.wr_count);
endfunction

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

task automatic test_stash2_share();
  int          policy      [STASH_PORTS] = '{1, 1};
  int          b_gap = 8;
  int          host_gap = 40;
  longint      warm = 8_000;
  longint      after = 6_000;
  longint      start;
  longint      commit_start;
  longint      commit_cycles;
  longint      commit_limit;
  longint      next_report;
  longint      worst;
  longint      stalls;
  longint      first_stall;
  int          done_count;
  int          slow_reads;
  int          missing = 0;
  logic [31:0] status;
  logic [511:0] expected;
  hly_axi_txn  scratch     [SHARE_SCRATCH_LINES];
  addr_t       scratch_base;
  addr_t       scratch_xlated;
  void'($value$plusargs("B_GAP=%d", b_gap));
  void'($value$plusargs("HOST_GAP=%d", host_gap));
  void'($value$plusargs("WARM=%d", warm));
  void'($value$plusargs("AFTER=%d", after));

  // Ways and windows
  reg_write(16'h040 + 16'(4 * S2_RING_PART[0]), SHARE_MASK_RING);
  reg_write(16'h040 + 16'(4 * S2_RING_PART[1]), SHARE_MASK_RING);
  reg_write(16'h040 + 16'(4 * S2_HOST_PART), SHARE_MASK_RING);
  reg_write(16'h040 + 16'(4 * ST_REC_PART), SHARE_MASK_REC);
  reg_write(16'h040 + 16'(4 * SHARE_SCRATCH_PART), SHARE_MASK_SCRATCH);
  dt_set_window(SHARE_WIN_SCRATCH, win_ctrl(1'b1, 0, 1'b0, SHARE_SCRATCH_PART, 1'b0, 1'b0),
                SHARE_SCRATCH_MB, SHARE_SCRATCH_MB, SHARE_SCRATCH_MB + ST_REMAP_OFFSET);
  s2_setup(SHARE_RING_MBS, policy, 1);

  // Dirty scratch lines for the commit's clean
  scratch_base   = {SHARE_SCRATCH_MB, 20'h0};
  scratch_xlated = {SHARE_SCRATCH_MB + ST_REMAP_OFFSET, 20'h0};
  for (int line = 0; line < SHARE_SCRATCH_LINES; line++) begin
    scratch[line] = make_burst(1'b1, scratch_base + addr_t'(64 * line), 8'd1, 3'd5, BURST_INCR,
                               6'(line));
    host_push(line % HOSTS, scratch[line]);
  end
  hosts_wait_idle(100_000);

  // Load: both ports at full rate, slowed write responses, host misses
  share_throttle_on = 1'b1;
  fork
    share_throttle(b_gap);
  join_none
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_set_pace(port, S2_PACE_FULL);
    s2_count_stalls(port, 1'b1);
    s2_running[port] = 1'b1;
  end
  fork
    s2_stream(0, 4096, 4);
    s2_stream(1, 4096, 4);
  join_none
  start = cycle;
  st_host_txns.delete();
  share_hosts_start(host_gap);
  for (longint elapsed = 0; elapsed < warm; elapsed += 2_000) begin
    wait_cycles(2_000);
    share_host_progress("stash2 share");
  end

  // Commit bound. A fully dirty full-size cache is cleaned within 50,000
  // cycles, so the walk of the test build's 64 sets takes at most 6,250. The
  // clean's 1,024 lines, 512 behind each memory port, and the 64 entries that
  // already hold that port's slices full then drain at one line per response
  // or better, one response every B_GAP cycles. Fills outrank visits and take
  // at most one entry per host read, and the four hosts read one line every
  // HOST_GAP cycles each, spread evenly over the ports. The claim keeps stash
  // writes off the rest, so the write-backs take at most
  // (512 + 64) / (1 / B_GAP - 2 / HOST_GAP) cycles.
  if (host_gap <= 2 * b_gap) $fatal(1, "stash2 share: HOST_GAP must exceed 2 x B_GAP");
  commit_limit = 6_250 + (SHARE_SCRATCH_LINES / MEM_PORTS + 4 * 16) * b_gap * host_gap /
      (host_gap - 2 * b_gap);
  dt_set_window(SHARE_WIN_SCRATCH, win_ctrl(1'b0, 0, 1'b0, SHARE_SCRATCH_PART, 1'b0, 1'b0),
                SHARE_SCRATCH_MB, SHARE_SCRATCH_MB, SHARE_SCRATCH_MB + ST_REMAP_OFFSET);
  reg_write(16'h00C, 32'h1);
  commit_start = cycle;
  next_report = cycle + 2_000;
  do begin
    reg_read(16'h008, status);
    if (cycle >= next_report) begin
      next_report += 2_000;
      share_host_progress("stash2 share");
      $display("stash2 share: %0d of %0d scratch lines in memory",
               share_scratch_written(scratch, scratch_xlated), SHARE_SCRATCH_LINES);
    end
    if (cycle - commit_start > commit_limit) begin
      tb_fail($sformatf("stash2 share: commit still pending after %0d cycles", commit_limit));
      break;
    end
  end while (status[1]);
  commit_cycles = cycle - commit_start;
  if (!status[1]) hly_model_commit_done();
  $display("stash2 share: commit written at cycle %0d, swap seen %0d cycles later (bound %0d)",
           commit_start, commit_cycles, commit_limit);

  // Memory holds every scratch line at the swap
  for (int line = 0; line < SHARE_SCRATCH_LINES; line++) begin
    expected = {scratch[line].wdata[1], scratch[line].wdata[0]};
    if (hly_mem_img_pkg::mem_read_line(scratch_xlated + addr_t'(64 * line)) !== expected) begin
      missing++;
      if (missing <= 4) tb_fail($sformatf("stash2 share: scratch line %0d not in memory", line));
    end
  end
  if (missing != 0) tb_fail($sformatf("stash2 share: %0d scratch lines not in memory", missing));
  wait_cycles(int'(after));

  // Hosts finish under the load, then the ports stop and memory speeds up
  share_hosts_on = 1'b0;
  hosts_wait_idle(50_000);
  for (int port = 0; port < STASH_PORTS; port++) s2_running[port] = 1'b0;
  for (int port = 0; port < STASH_PORTS; port++) st_port_wait_sent(port, 100_000, "stash2 share");
  for (int port = 0; port < STASH_PORTS; port++) begin
    stalls = s2_stalls(port, first_stall);
    $display("stash2_share_port%0d_tready_low_cycles=%0d over %0d cycles", port, stalls,
             cycle - start);
    s2_count_stalls(port, 1'b0);
  end
  share_throttle_on = 1'b0;
  for (int port = 0; port < STASH_PORTS; port++) st_port_wait_quiet(port, 100_000, "stash2 share");

  // Host reads within the target-3 bound
  worst = st_host_worst(done_count);
  slow_reads = 0;
  foreach (st_host_txns[i]) begin
    if (st_host_txns[i].done && st_host_txns[i].t_done - st_host_txns[i].t_addr > SHARE_HOST_LIMIT)
      slow_reads++;
  end
  $display("stash2 share: %0d host reads, worst latency %0d cycles, %0d over %0d", done_count,
           worst, slow_reads, SHARE_HOST_LIMIT);
  if (done_count != st_host_txns.size()) begin
    tb_fail($sformatf("stash2 share: %0d of %0d host reads completed", done_count,
                      st_host_txns.size()));
  end
  if (worst > SHARE_HOST_LIMIT) begin
    tb_fail($sformatf("stash2 share: %0d host reads over %0d cycles, worst %0d", slow_reads,
                      SHARE_HOST_LIMIT, worst));
  end

  // Records and ring data of both ports
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_check_records(port, "stash2 share");
    s2_check_stored(port, "stash2 share");
    s2_check_tail(port, "stash2 share");
  end
  st_check_regs("stash2 share");
endtask

initial begin
  if (test_selected("stash2_share")) begin
    wait_ready();
    test_stash2_share();
    st_finish_report();
    finish_test();
  end
end
