// ============================================================================
// bw_rate.svh : read rate of a hard-limited partition at each memory port
// ============================================================================

// Four hosts keep partition A's read misses waiting, so the regulator alone
// sets the rate. The window is at least 20,000 cycles and 50 refills long.
task automatic test_bw_rate();
  int rate = 410;
  int burst = 64;
  longint window;
  longint limit;
  longint start;
  longint thin = 0;
  longint counted = 0;
  void'($value$plusargs("RATE=%d", rate));
  void'($value$plusargs("BURST=%d", burst));
  window = (50 * longint'(BW_REFILL_ONE) + rate - 1) / rate;
  if (window < 20_000) window = 20_000;
  void'($value$plusargs("WINDOW=%d", window));
  $display("bw_rate: RATE %0d BURST %0d, window of %0d cycles (%.1f refills)", rate, burst, window,
           real'(window) * real'(rate) / real'(BW_REFILL_ONE));

  bw_windows();
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  bw_set(BW_PART_A, BW_HARD, rate, burst);
  bw_arm_window(BW_PART_A, window);

  // 512-byte reads of new lines, each host in its own 32 MiB
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 0, 4);
    join_none
  end

  // Both windows open and close; the hosts must keep reads waiting throughout
  limit = (longint'(burst + BW_OVERSHOOT_LINES + 4) * BW_REFILL_ONE) / rate + 10_000;
  start = cycle;
  while (!(bw_win_done[0][BW_PART_A] && bw_win_done[1][BW_PART_A])) begin
    if (cycle - start > limit + window) begin
      tb_fail($sformatf("bw_rate: windows not complete after %0d cycles (bucket emptied at %0d and %0d)",
                        cycle - start, bw_empty_at[0][BW_PART_A], bw_empty_at[1][BW_PART_A]));
      break;
    end
    if (bw_empty_at[0][BW_PART_A] >= 0 || bw_empty_at[1][BW_PART_A] >= 0) begin
      int open_reads = 0;
      for (int h = 0; h < HOSTS; h++) open_reads += bw_host_pending(h);
      counted++;
      if (open_reads < 8) thin++;
    end
    @(posedge clk);
  end
  for (int m = 0; m < MEM_PORTS; m++) begin
    $display("bw_rate: port %0d bucket first empty at cycle %0d", m, bw_empty_at[m][BW_PART_A]);
    if (bw_win_done[m][BW_PART_A]) begin
      bw_rate_check($sformatf("bw_rate RATE %0d", rate), m, bw_win_lines[m][BW_PART_A], window,
                    rate, burst);
    end
  end
  $display("bw_rate: fewer than 8 reads open at the hosts in %0d of %0d cycles", thin, counted);
  if (thin * 100 > counted) tb_fail("bw_rate: the hosts did not keep reads waiting");

  // Held reads are released by MODE off, then the counters against the fills
  bw_stop_all("bw_rate");
  bw_check_counters("bw_rate");
endtask

initial begin
  if (test_selected("bw_rate")) begin
    wait_ready();
    test_bw_rate();
    finish_test();
  end
end
