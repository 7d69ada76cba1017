// ============================================================================
// bw_change.svh : settings changed in traffic, reset, maintenance, random
// ============================================================================

// ----------------------------------------------------------------------------
// MODE, RATE and BURST changed while A misses continuously
// ----------------------------------------------------------------------------

localparam longint BW_CHANGE_WINDOW = 10_000;

// Open a window on both ports and check A's lines against the bound
task automatic bw_change_window(int rate, int burst, string what);
  longint start;
  longint limit;
  bw_arm_window(BW_PART_A, BW_CHANGE_WINDOW);
  limit = (longint'(burst + BW_OVERSHOOT_LINES + 4) * BW_REFILL_ONE) / rate + 2 * BW_CHANGE_WINDOW;
  start = cycle;
  while (!(bw_win_done[0][BW_PART_A] && bw_win_done[1][BW_PART_A])) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: window not complete after %0d cycles", what, limit));
      return;
    end
    @(posedge clk);
  end
  for (int m = 0; m < MEM_PORTS; m++) begin
    bw_rate_check(what, m, bw_win_lines[m][BW_PART_A], BW_CHANGE_WINDOW, rate, burst);
  end
endtask

// Lines of A at both ports over the next `cycles`
task automatic bw_change_count(longint cycles, output longint lines);
  longint earlier;
  earlier = bw_rd_total(BW_PART_A);
  wait_cycles(cycles);
  lines = bw_rd_total(BW_PART_A) - earlier;
endtask

task automatic test_bw_change();
  longint free_lines;
  longint released;
  longint soft_lines;

  bw_windows();
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 0, 4);
    join_none
  end

  // Off counts only
  bw_set(BW_PART_A, BW_OFF, 410, 64);
  wait_cycles(1000);
  bw_change_count(5000, free_lines);
  $display("bw_change: A off sent %0d lines in 5000 cycles", free_lines);

  // Off to hard, then RATE and BURST changed while hard
  bw_set(BW_PART_A, BW_HARD, 410, 64);
  bw_change_window(410, 64, "bw_change off to hard RATE 410");
  bw_set(BW_PART_A, BW_HARD, 2048, 64);
  bw_change_window(2048, 64, "bw_change RATE 2048");
  bw_set(BW_PART_A, BW_HARD, 2048, 4);
  bw_change_window(2048, 4, "bw_change BURST 4");
  bw_set(BW_PART_A, BW_HARD, 41, 1023);
  bw_change_window(41, 1023, "bw_change RATE 41 BURST 1023");

  // Hard to off releases the held fills at once
  bw_set(BW_PART_A, BW_OFF, 41, 1023);
  bw_change_count(2000, released);
  $display("bw_change: %0d lines in the 2000 cycles after hard to off (hard allowed %.1f)", released,
           2.0 * 41.0 * 2000.0 / real'(BW_REFILL_ONE) + 2.0 * (1023 + BW_OVERSHOOT_LINES));
  if (real'(released) < 0.5 * real'(free_lines) * 2000.0 / 5000.0) begin
    tb_fail($sformatf("bw_change: only %0d lines in the 2000 cycles after MODE off", released));
  end

  // Off to hard again, then soft alone is not held
  bw_set(BW_PART_A, BW_HARD, 410, 16);
  bw_change_window(410, 16, "bw_change off to hard again");
  bw_set(BW_PART_A, BW_SOFT, 410, 16);
  wait_cycles(1000);
  bw_change_count(5000, soft_lines);
  $display("bw_change: A soft sent %0d lines in 5000 cycles", soft_lines);
  if (real'(soft_lines) < 0.9 * real'(free_lines)) begin
    tb_fail($sformatf("bw_change: A soft alone sent %0d lines, %0d when off", soft_lines, free_lines));
  end
  bw_stop_all("bw_change");
  bw_check_counters("bw_change");
endtask

// ----------------------------------------------------------------------------
// Reset with fills held, and accesses in the first cycle after it
// ----------------------------------------------------------------------------

task automatic test_bw_reset();
  logic [31:0] value;

  bw_windows();
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  for (int round = 0; round < 2; round++) begin
    string what;
    what = $sformatf("bw_reset round %0d", round);
    bw_set(BW_PART_A, BW_HARD, 1, 1);
    bw_set(BW_PART_B, BW_SOFT, 100, 8);
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      bw_run[host] = 1'b1;
      fork
        bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000 + addr_t'(round) * 'h10_0000,
                  15, 512, 0, 4);
      join_none
    end
    wait_cycles(3000 + 500 * round);
    $display("%s: %0d reads open at the hosts, %0d fills of A so far", what,
             bw_host_pending(0) + bw_host_pending(1) + bw_host_pending(2) + bw_host_pending(3),
             bw_rd_total(BW_PART_A));
    for (int h = 0; h < HOSTS; h++) bw_run[h] = 1'b0;
    rt_reset_and_check(dt_reset_cycles(3 + 7 * round), what);

    // Settings return to reset, and the counters start again
    for (int p = 0; p < BW_PARTS; p++) reg_read(16'h0C0 + 16'(4 * p), value);
    bw_check_counters(what);

    // Regulation works after the reset
    bw_windows();
    bw_set(BW_PART_A, BW_HARD, 410, 64);
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      bw_run[host] = 1'b1;
      fork
        bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000 + 'h80_0000, 15, 512, 0, 4);
      join_none
    end
    bw_change_window(410, 64, {what, " after reset"});
    bw_stop_all(what);
  end
  bw_check_counters("bw_reset");
endtask

// ----------------------------------------------------------------------------
// Maintenance clean of a hard-limited partition
// ----------------------------------------------------------------------------

localparam int BW_MAINT_LINES = 1024;

// Full-line writes that leave A's lines dirty, with the data kept
task automatic bw_dirty_lines(int round, output bit [511:0] written[BW_MAINT_LINES]);
  hly_axi_txn txns[$];
  hly_axi_txn txn;
  for (int line = 0; line < BW_MAINT_LINES; line++) begin
    txn = make_burst(1'b1, {BW_A_MB, 20'h0} + 'h100_0000 + addr_t'(64 * line), 8'd1, 3'd5,
                     BURST_INCR, 6'(line % 16));
    host_push(1 + 2 * (line % 2), txn);
    txns.push_back(txn);
    written[line] = {txn.wdata[1], txn.wdata[0]};
  end
  foreach (txns[k]) dt_wait_done(txns[k], 100_000, "bw_maint dirty line write");
  $display("bw_maint round %0d: %0d dirty lines written", round, BW_MAINT_LINES);
endtask

// The clean writes back every dirty line of A, whose writes are never held,
// while A's reads are held on other hosts
task automatic test_bw_maint();
  bit [511:0] written[BW_MAINT_LINES];
  longint started;
  longint done;
  longint took[2];
  int stale;
  addr_t translated;

  bw_windows();
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  for (int round = 0; round < 2; round++) begin
    if (round == 1) begin
      bw_set(BW_PART_A, BW_HARD, 41, 16);
      for (int h = 0; h < HOSTS; h += 2) begin
        automatic int host = h;
        bw_run[host] = 1'b1;
        fork
          bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000 + 'h200_0000, 15, 512, 0, 4);
        join_none
      end
      wait_cycles(3000);
    end
    bw_dirty_lines(round, written);
    mc_maint_start(1, 1, BW_PART_A, started);
    mc_maint_wait(100_000, done);
    took[round] = done - started;
    stale = 0;
    for (int line = 0; line < BW_MAINT_LINES; line++) begin
      translated = {BW_A_XMB, 20'h0} + 'h100_0000 + addr_t'(64 * line);
      if (hly_mem_img_pkg::mem_read_line(translated) != written[line]) stale++;
    end
    $display("bw_maint: clean of partition %0d %s took %0d cycles, %0d of %0d lines stale in memory",
             BW_PART_A, round == 0 ? "with MODE off" : "hard at RATE 41 with its fills held",
             took[round], stale, BW_MAINT_LINES);
    if (stale != 0) tb_fail($sformatf("bw_maint: %0d dirty lines not written back by the clean", stale));
  end
  if (took[1] > 2 * took[0] + 2000) begin
    tb_fail($sformatf("bw_maint: clean took %0d cycles hard, %0d off", took[1], took[0]));
  end
  bw_stop_all("bw_maint");
  bw_check_counters("bw_maint");
endtask

// ----------------------------------------------------------------------------
// Random traffic with random settings
// ----------------------------------------------------------------------------

// Legal and refused BW_CTRL values; the model predicts PSLVERR of each
function automatic logic [31:0] bw_random_ctrl();
  int roll;
  int mode;
  int rate;
  int burst;
  roll  = pick(0, 99);
  mode  = (roll < 25) ? BW_OFF : (roll < 50) ? BW_SOFT : (roll < 95) ? BW_HARD : 3;
  rate  = (pick(0, 9) == 0) ? pick(0, 64) : pick(200, 4095);
  burst = (pick(0, 9) == 0) ? pick(0, 4) : pick(1, 1023);
  return bw_ctrl_value(mode, rate, burst);
endfunction

task automatic bw_random_host(int h, int count);
  hly_axi_txn txn;
  addr_t low;
  int roll;
  for (int i = 0; i < count; i++) begin
    while (host_queued(h) >= 4) @(posedge clk);
    roll = pick(0, 99);
    if (roll < 35) low = {BW_A_MB, 20'h0} + addr_t'(h) * 'h4_0000;
    else if (roll < 65) low = {BW_B_MB, 20'h0} + addr_t'(h % 2) * 'h4_0000;
    else if (roll < 80) low = {BW_A_UNC_MB, 20'h0} + addr_t'(h) * 'h4000;
    else if (roll < 90) low = {BW_C_MB, 20'h0};
    else low = {BW_C_BYPASS_MB, 20'h0} + addr_t'(h) * 'h4000;
    txn = random_burst(pick(0, 1), low, low + 'h3_FFFF, FAULT_NONE);
    host_push(h, txn);
  end
endtask

task automatic test_bw_random();
  int txns = 1000;
  bit running;
  int changes = 0;
  int part;
  logic [31:0] value;
  void'($value$plusargs("TXNS=%d", txns));

  bw_windows();
  hosts_backpressure(90, 90);
  hosts_outstanding(16, 16);

  // A low hard limit on A for the first 2,000 cycles, so that every seed
  // holds reads
  bw_set(BW_PART_A, BW_HARD, pick(1, 64), pick(1, 16));
  running = 1'b1;
  fork
    begin
      fork
        bw_random_host(0, txns);
        bw_random_host(1, txns);
        bw_random_host(2, txns);
        bw_random_host(3, txns);
      join
      hosts_wait_idle(1_000_000);
      running = 1'b0;
    end
    begin
      wait_cycles(2000);
      while (running) begin
        part  = (pick(0, 2) == 0) ? BW_PART_C : (pick(0, 1) == 0 ? BW_PART_A : BW_PART_B);
        value = bw_random_ctrl();
        bw_write_ctrl(part, value);
        changes++;
        wait_cycles(pick(100, 1500));
      end
    end
  join
  $display("bw_random: %0d BW_CTRL writes during %0d transactions per host, hard partitions over their read budget in %0d port cycles",
           changes, txns, bw_over_cycles);
  if (bw_over_cycles == 0) tb_fail("bw_random: no hard partition went over its read budget");
  bw_stop_all("bw_random");
  bw_check_counters("bw_random");
endtask

initial begin
  if (test_selected("bw_change")) begin
    wait_ready();
    test_bw_change();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_reset")) begin
    wait_ready();
    test_bw_reset();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_maint")) begin
    wait_ready();
    test_bw_maint();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_random")) begin
    wait_ready();
    test_bw_random();
    finish_test();
  end
end
