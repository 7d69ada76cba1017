// ============================================================================
// reset_mid.svh : short reset with hosts, stash and a commit busy
// ============================================================================

// Host windows beside the stash windows 0 to 3: uncached and bypass areas of
// the reset traffic helpers
localparam int RM_WIN_UNCACHED = 4;
localparam int RM_WIN_BYPASS = 5;

// Uncached read that memory holds, so that the commit which changes its
// window stays pending until the reset
localparam addr_t RM_HELD = 40'h00_0051_0000;
localparam addr_t RM_HELD_XLATED = 40'h00_1801_0000;

task automatic rm_windows(bit nt);
  dt_set_window(RM_WIN_UNCACHED, win_ctrl(1'b0, 0, 1'b0, 0, nt, 1'b0), 20'h005, 20'h005, 20'h180);
  dt_set_window(RM_WIN_BYPASS, win_ctrl(1'b1, 2, 1'b0, 0, 1'b0, 1'b0), 20'h002, 20'h002, 20'h102);
endtask

task automatic rm_stash_setup();
  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 1, 8'b0000_0001);
  st_resync(0, 0);
endtask

task automatic test_reset_mid_traffic();
  bit [511:0] written[RT_DIRTY_LINES];
  hly_axi_txn held;
  logic [31:0] status;
  int first;
  string what = "reset_mid_traffic";

  rm_stash_setup();
  rm_windows(1'b0);
  commit_windows(10_000);
  hosts_backpressure(70, 70);
  hosts_outstanding(16, 16);
  dt_mem_ready(60, 40);
  rt_dirty_lines(written);

  // Stash bursts and host traffic on every port
  hosts_gaps(10, 10);
  hosts_late_w(20, 50);
  fork
    sr_traffic(300, 0);
    rt_traffic(0, 1000);
    rt_traffic(1, 1000);
    rt_traffic(2, 1000);
    rt_traffic(3, 1000);
  join_none
  wait_cycles(1500);

  // A commit of the uncached window waits for the held read
  g_mem[0].u_mem.set_rd_hold_range(RM_HELD_XLATED, RM_HELD_XLATED + 63);
  g_mem[1].u_mem.set_rd_hold_range(RM_HELD_XLATED, RM_HELD_XLATED + 63);
  held = make_burst(1'b0, RM_HELD, 8'd1, 3'd5, BURST_INCR, 6'd3);
  held.model_on = 1'b0;
  host_push(3, held);
  dt_wait_accepted(held, 20_000, {what, ", held read"});
  wait_cycles(100);
  set_window(RM_WIN_UNCACHED, win_ctrl(1'b0, 0, 1'b0, 0, 1'b1, 1'b0), 20'h005, 20'h005, 20'h180);
  reg_write(16'h00C, 32'h1);
  wait_cycles(200);
  reg_read(16'h008, status);
  disable fork;

  $display("%s: reset at cycle %0d with %0d host transactions open, %0d bursts waiting, STATUS 0x%08h",
           what, cycle, hosts_pending(), st_port_pending(0), status);
  if (hosts_pending() == 0) tb_fail({what, ": no host transaction open at the reset"});
  if (st_port_pending(0) == 0) tb_fail({what, ": no burst waiting at the reset"});
  if (!status[1]) tb_fail({what, ": no commit pending at the reset"});
  st_rec_on = 1'b0;
  rt_reset_and_check(dt_reset_cycles(1), what);
  g_mem[0].u_mem.clear_holds();
  g_mem[1].u_mem.clear_holds();
  rt_check_dirty(written, what);

  // The block works again, checked by the model
  rm_stash_setup();
  rm_windows(1'b1);
  commit_windows(10_000);
  first = hly_model_stash_port_count(0);
  fork
    sr_traffic(60, 0);
    rt_traffic(0, 100);
    rt_traffic(1, 100);
    rt_traffic(2, 100);
    rt_traffic(3, 100);
  join
  hosts_wait_idle(100_000);
  st_port_wait_quiet(0, 50_000, what);
  st_port_check_records(0, first, hly_model_stash_port_count(0) - 1, what);
  st_check_ring(0, 0, int'(hly_model_stash_ring(0, RING_FILL)), what);
  st_check_regs(what);
  dt_ref_from_memory = 1'b0;
  dt_mem_ready(100, 0);
endtask

initial begin
  if (test_selected("reset_mid_traffic")) begin
    wait_ready();
    test_reset_mid_traffic();
    st_finish_report();
    finish_test();
  end
end
