// ============================================================================
// first_cycle.svh : AR, AW and APB in the first cycle after reset
// ============================================================================

// Power-up: every window is disabled, so the first accesses answer DECERR
// once the initialization walk is over
hly_axi_txn fc_powerup[HOSTS][$];

task automatic fc_check_powerup();
  longint last_clear;
  longint first_set;
  dt_check_first_apb("power-up");
  dt_poll_init_done(20 * longint'(SETS) + 1000, last_clear, first_set);
  dt_watch_ready = 1'b0;
  dt_check_first_cycle(4'b0101, 4'b1010, "power-up");
  for (int h = 0; h < HOSTS; h++) begin
    foreach (fc_powerup[h][i]) begin
      hly_axi_txn txn = fc_powerup[h][i];
      string what = $sformatf("power-up host %0d %s", h, txn.describe());
      dt_wait_done(txn, 20_000, what);
      if (txn.write) dt_check_bresp(txn, 2'b11, what);
      else void'(dt_check_read(txn, null, 2'b11, what));
    end
  end
endtask

task automatic test_first_cycle();
  bit [511:0] written[RT_DIRTY_LINES];

  // After a reset of an idle block, with window 0 committed during the walk
  for (int round = 0; round < 2; round++) begin
    dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
    commit_windows(10_000);
    rt_dirty_lines(written);
    wait_cycles(50);
    rt_reset_and_check(dt_reset_cycles(3 + 20 * round), $sformatf("idle reset %0d", round));
    rt_check_dirty(written, $sformatf("idle reset %0d", round));
  end
endtask

initial begin
  if (test_selected("first_cycle")) begin
    // Hosts 0 and 2 read, hosts 1 and 3 write, in windows not yet enabled
    for (int h = 0; h < HOSTS; h++) begin
      hly_axi_txn txn;
      if (h % 2 == 0)
        txn = make_burst(1'b0, 40'h00_0010_0000 + addr_t'(h) * 64, 8'd1, 3'd5, BURST_INCR, 6'(h));
      else txn = dt_write_txn(40'h00_0010_0000 + addr_t'(h) * 64, 3, 5, BURST_INCR, h, 0);
      fc_powerup[h].push_back(txn);
    end

    // The testbench ends reset at its tenth edge
    repeat (9) @(posedge clk);
    @(negedge clk);
    dt_present_first_cycle('1, fc_powerup);
    fc_check_powerup();
    wait_ready();
    test_first_cycle();
    finish_test();
  end
end
