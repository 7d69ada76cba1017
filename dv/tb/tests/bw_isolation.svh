// ============================================================================
// bw_isolation.svh : other partitions beside a hard-limited one, soft ranking
// ============================================================================

// Slice that the column stride aims at
localparam int BW_COLUMN_SLICE = 0;

// Cycles of each measured phase, and of the settling before it
localparam longint BW_PHASE = 15_000;
localparam longint BW_SETTLE = 3_000;

// Cycles in which the aimed slice holds its at-cap bit for A, read from the
// slice's port because no other output shows it
longint bw_at_cap_cycles = 0;

// The block stays in a netlist build, empty there, because every process
// takes a seed in order and a missing one would change the random stimulus
// of the tests below it.
always @(posedge clk) begin
`ifndef HLY_TB_NETLIST
  if (rst_n && u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_at_cap[BW_PART_A]) bw_at_cap_cycles++;
`endif
end

// Partition B reads new lines at 40% of each memory port (two hosts, each a
// 512-byte read every 20 cycles) while the stash runs target-1 traffic. A is
// hard-limited to 10% and misses continuously from hosts 0 and 1, spread over
// the slices or aimed at one slice at a 512-byte stride. B's read throughput
// with A busy must stay within 2% of its throughput with A idle.
task automatic test_bw_isolation();
  bit column;
  longint idle_beats;
  longint busy_beats;
  longint a_lines[MEM_PORTS];
  longint at_cap_earlier;
  longint phase_start;
  longint idle_start;
  longint busy_start;
  real mean;
  longint worst;
  int count;
  real change;
  string what;
  column = $test$plusargs("COLUMN");
  what   = column ? "bw_isolation one slice" : "bw_isolation spread";

  bw_windows();
  bw_stash_setup(0, BW_RING_MBS);
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  bw_set(BW_PART_A, BW_HARD, 410, 64);
  bw_stash_start();
  for (int h = 2; h < HOSTS; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_B_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 20, 2);
    join_none
  end

  // B with A idle
  wait_cycles(BW_SETTLE);
  idle_start = cycle;
  bw_measure(4'b1100, BW_PHASE, idle_beats);
  bw_latency(2, idle_start, cycle, mean, worst, count);
  $display("%s: A idle, B %0d beats in %0d cycles (%.3f lines per cycle), host 2 mean latency %.1f worst %0d over %0d reads",
           what, idle_beats, BW_PHASE, real'(idle_beats) / 2.0 / real'(BW_PHASE), mean, worst,
           count);
`ifndef HLY_TB_NETLIST
  hly_tb_issue_stats_pkg::report({what, ", A idle"});
`endif

  // A missing continuously
  for (int h = 0; h < 2; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      if (column) bw_column(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, BW_COLUMN_SLICE, 4);
      else bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 0, 4);
    join_none
  end
  wait_cycles(BW_SETTLE);
  for (int m = 0; m < MEM_PORTS; m++) a_lines[m] = bw_rd_lines[m][BW_PART_A];
  at_cap_earlier = bw_at_cap_cycles;
  bw_arm_window(BW_PART_A, BW_PHASE);
  busy_start = cycle;
  bw_measure(4'b1100, BW_PHASE, busy_beats);
  bw_latency(2, busy_start, cycle, mean, worst, count);
  $display("%s: A busy, B %0d beats in %0d cycles (%.3f lines per cycle), host 2 mean latency %.1f worst %0d over %0d reads",
           what, busy_beats, BW_PHASE, real'(busy_beats) / 2.0 / real'(BW_PHASE), mean, worst,
           count);
  for (int m = 0; m < MEM_PORTS; m++) begin
    $display("%s: A sent %0d lines at port %0d in the same %0d cycles (RATE x cycles %.1f)", what,
             bw_rd_lines[m][BW_PART_A] - a_lines[m], m, BW_PHASE,
             410.0 * real'(BW_PHASE) / real'(BW_REFILL_ONE));
  end
  if (column) begin
    $display("%s: slice %0d held A at its MSHR cap in %0d of %0d cycles", what, BW_COLUMN_SLICE,
             bw_at_cap_cycles - at_cap_earlier, BW_PHASE);
  end
  change = 100.0 * (real'(busy_beats) - real'(idle_beats)) / real'(idle_beats);
  $display("%s: B read throughput changed by %.2f%% with A busy", what, change);
  $display("%s: stash TREADY low with a beat waiting in %0d cycles so far", what,
           u_stash.stall_cycles);
`ifndef HLY_TB_NETLIST
  hly_tb_issue_stats_pkg::report({what, ", A busy"});
`endif

  // Within 2% of the figure with A idle
  if (idle_beats == 0 || change < -2.0 || change > 2.0) begin
    tb_fail($sformatf("%s: B read throughput changed by %.2f%% with A busy, limit 2%%", what,
                      change));
  end

  // A must have been over its budget, and aimed at one slice, at the cap
  if (bw_empty_at[0][BW_PART_A] < 0 && bw_empty_at[1][BW_PART_A] < 0) begin
    tb_fail({what, ": A never used up its read bucket, so no fill was held"});
  end else if (column && bw_at_cap_cycles == at_cap_earlier) begin
    tb_fail({what, ": A never reached the MSHR cap"});
  end

  for (int h = 0; h < HOSTS; h++) bw_run[h] = 1'b0;
  bw_stash_finish(what);
  bw_stop_all(what);
  bw_check_counters(what);
endtask

// A alone in soft mode keeps at least 90% of its throughput with MODE off.
// With memory slowed, A and B both reading and A soft and over budget, B
// gains throughput or loses latency against the same run with A off.
task automatic test_bw_soft();
  longint off_beats;
  longint soft_beats;
  longint b_beats[2];
  longint a_beats[2];
  real b_mean[2];
  real b_share[2];
  longint worst;
  int count;
  longint start;
  real ratio;
  bit ranked;

  bw_windows();
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  bw_set(BW_PART_A, BW_OFF, 410, 64);
  for (int h = 0; h < 2; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 0, 4);
    join_none
  end

  // A alone, off then soft
  wait_cycles(BW_SETTLE);
  bw_measure(4'b0011, BW_PHASE, off_beats);
  bw_set(BW_PART_A, BW_SOFT, 410, 64);
  wait_cycles(BW_SETTLE);
  bw_measure(4'b0011, BW_PHASE, soft_beats);
  ratio = 100.0 * real'(soft_beats) / real'(off_beats);
  $display("bw_soft: A alone %.3f lines per cycle off, %.3f soft at RATE 410 (%.1f%%)",
           real'(off_beats) / 2.0 / real'(BW_PHASE), real'(soft_beats) / 2.0 / real'(BW_PHASE),
           ratio);
  if (off_beats == 0 || ratio < 90.0) begin
    tb_fail($sformatf("bw_soft: A alone in soft mode reached %.1f%% of its throughput off", ratio));
  end

  // A beside B with memory taking a request in half the cycles. Four reads
  // per host keep the queues short of the age limit, which is raised to its
  // largest value, so that the ranking and not the aging decides. A is off,
  // then soft.
  dt_mem_ready(50, 0);
  reg_write(16'h010, 32'd255);
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 4, 4);
  for (int h = 2; h < HOSTS; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_B_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 0, 4);
    join_none
  end
  for (int round = 0; round < 2; round++) begin
    bw_set(BW_PART_A, round == 0 ? BW_OFF : BW_SOFT, 410, 64);
    wait_cycles(BW_SETTLE);
    start = cycle;
    fork
      bw_measure(4'b1100, BW_PHASE, b_beats[round]);
      bw_measure(4'b0011, BW_PHASE, a_beats[round]);
    join
    bw_latency(2, start, cycle, b_mean[round], worst, count);
    b_share[round] = 100.0 * real'(b_beats[round]) / real'(a_beats[round] + b_beats[round]);
    $display("bw_soft: A %s beside B: A %.3f lines per cycle, B %.3f (%.1f%% of both), B mean latency %.1f worst %0d",
             round == 0 ? "off" : "soft", real'(a_beats[round]) / 2.0 / real'(BW_PHASE),
             real'(b_beats[round]) / 2.0 / real'(BW_PHASE), b_share[round], b_mean[round], worst);
  end
  ranked = real'(b_beats[1]) >= 1.05 * real'(b_beats[0]) || b_mean[1] <= 0.9 * b_mean[0];
  if (!ranked) begin
    tb_fail($sformatf("bw_soft: B not ahead of soft A: throughput %0d then %0d beats, mean latency %.1f then %.1f",
                      b_beats[0], b_beats[1], b_mean[0], b_mean[1]));
  end

  dt_mem_ready(100, 0);
  reg_write(16'h010, 32'd64);
  bw_stop_all("bw_soft");
  bw_check_counters("bw_soft");
endtask

initial begin
  if (test_selected("bw_isolation")) begin
    wait_ready();
    test_bw_isolation();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_soft")) begin
    wait_ready();
    test_bw_soft();
    finish_test();
  end
end
