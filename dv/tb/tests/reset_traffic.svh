// ============================================================================
// reset_traffic.svh : reset in the middle of traffic on every port
// ============================================================================

// Host areas: window 0 cacheable, 1 uncached, 2 bypass
localparam addr_t RT_NORMAL = 40'h00_0010_0000;
localparam addr_t RT_DIRTY = 40'h00_0010_8000;
localparam addr_t RT_FIRST = 40'h00_0010_C000;
localparam addr_t RT_UNCACHED = 40'h00_0050_0000;
localparam addr_t RT_BYPASS = 40'h00_0020_0000;
localparam int RT_DIRTY_LINES = 32;

task automatic rt_windows();
  dt_set_window(1, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h005, 20'h005, 20'h180);
  dt_set_window(2, win_ctrl(1'b1, 2, 1'b0, 0, 1'b0, 1'b0), 20'h002, 20'h002, 20'h102);
endtask

// Random model-checked traffic on one host in the three windows
task automatic rt_traffic(int h, int count);
  hly_axi_txn txn;
  addr_t low;
  int roll;
  for (int i = 0; i < count; i++) begin
    while (host_queued(h) >= 4) @(posedge clk);
    roll = pick(0, 99);
    low  = (roll < 60) ? RT_NORMAL : (roll < 80) ? RT_BYPASS + addr_t'(h) * 'h4000 :
        RT_UNCACHED + addr_t'(h) * 'h4000;
    txn = random_burst(pick(0, 1), low, low + 'h3FFF, FAULT_NONE);
    host_push(h, txn);
  end
endtask

// Full-line writes that stay dirty in the cache, with their data kept
task automatic rt_dirty_lines(output bit [511:0] written[RT_DIRTY_LINES]);
  hly_axi_txn txn;
  for (int line = 0; line < RT_DIRTY_LINES; line++) begin
    txn = dt_write_txn(RT_DIRTY + addr_t'(line) * 64, 1, 5, BURST_INCR, line % 8, 0);
    host_push(line % HOSTS, txn);
    written[line] = {txn.wdata[1], txn.wdata[0]};
  end
  hosts_wait_idle(50_000);
endtask

// Reset with first-cycle accesses, window 0 set up and committed over APB
// during the initialization walk, then the checks of the first accesses.
// `readers` read lines of RT_DIRTY, `writers` write lines of RT_FIRST.
task automatic rt_reset_and_check(int unsigned reset_cycles, string what);
  hly_axi_txn queued[HOSTS][$];
  hly_axi_txn readers[HOSTS];
  hly_axi_txn writers[HOSTS];
  dt_expect expected[HOSTS];
  logic [31:0] status;
  longint last_clear;
  longint first_set;
  longint start;

  // Hosts 0 and 2 read, hosts 1 and 3 write, all in the first cycle
  for (int h = 0; h < HOSTS; h++) begin
    if (h % 2 == 0) begin
      readers[h] = make_burst(1'b0, RT_DIRTY + addr_t'(h) * 64, 8'd1, 3'd5, BURST_INCR, 6'(h));
      readers[h].model_on = 1'b0;
      queued[h].push_back(readers[h]);
    end else begin
      writers[h] = dt_write_txn(RT_FIRST + addr_t'(h) * 64, 1, 5, BURST_INCR, h, 30);
      writers[h].model_on = 1'b0;
      queued[h].push_back(writers[h]);
    end
  end
  hosts_gaps(0, 0);
  hosts_late_w(0, 0);
  dt_reset_with_access(reset_cycles, '1, queued);

  // Memory is all that survives
  dt_ref.delete();
  dt_ref_from_memory = 1'b1;

  // APB from the first cycle: the ID read, then window 0 and its commit
  dt_check_first_apb(what);
  dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  reg_write(16'h00C, 32'h1);
  start = cycle;
  do begin
    reg_read(16'h008, status);
    if (cycle - start > 1000) begin
      tb_fail($sformatf("%s: commit during the initialization walk did not finish", what));
      break;
    end
  end while (status[1]);
  hly_model_commit_done();
  if (status[0]) begin
    $display("%s: INIT_DONE was set before the commit finished", what);
  end
  dt_poll_init_done(20 * longint'(SETS) + 1000, last_clear, first_set);
  dt_watch_ready = 1'b0;
  dt_check_first_cycle(4'b0101, 4'b1010, what);

  // The first accesses complete, reads with memory's data
  for (int h = 0; h < HOSTS; h++) begin
    if (h % 2 == 0) begin
      expected[h] = dt_snapshot(readers[h]);
      dt_wait_done(readers[h], 20_000, $sformatf("%s: host %0d first-cycle read", what, h));
      void'(dt_check_read(
          readers[h], expected[h], 2'b00, $sformatf("%s: host %0d first-cycle read", what, h)
      ));
    end else begin
      dt_wait_done(writers[h], 20_000, $sformatf("%s: host %0d first-cycle write", what, h));
      dt_check_bresp(writers[h], 2'b00, $sformatf("%s: host %0d first-cycle write", what, h));
      dt_apply_write(writers[h]);
    end
  end
  for (int h = 1; h < HOSTS; h += 2) begin
    hly_axi_txn reader;
    dt_expect   check;
    reader = make_burst(1'b0, RT_FIRST + addr_t'(h) * 64, 8'd1, 3'd5, BURST_INCR, 6'd9);
    reader.model_on = 1'b0;
    check = dt_snapshot(reader);
    host_push(h ^ 1, reader);
    dt_wait_done(reader, 20_000, $sformatf("%s: read of the first-cycle write", what));
    void'(dt_check_read(
        reader, check, 2'b00, $sformatf("%s: read of host %0d's first-cycle write", what, h)
    ));
  end
endtask

// Lines written before the reset read as memory holds them
task automatic rt_check_dirty(bit [511:0] written[RT_DIRTY_LINES], string what);
  hly_axi_txn reader;
  dt_expect expected;
  int differ = 0;
  for (int line = 0; line < RT_DIRTY_LINES; line++) begin
    reader = make_burst(1'b0, RT_DIRTY + addr_t'(line) * 64, 8'd1, 3'd5, BURST_INCR, 6'(line % 8));
    reader.model_on = 1'b0;
    expected = dt_snapshot(reader);
    if ({expected.data[1], expected.data[0]} != written[line]) differ++;
    host_push(line % HOSTS, reader);
    dt_wait_done(reader, 20_000, what);
    void'(dt_check_read(reader, expected, 2'b00, $sformatf("%s: line %0d", what, line)));
  end
  $display("%s: %0d of %0d lines written before the reset differ from memory", what, differ,
           RT_DIRTY_LINES);
  if (differ == 0) tb_fail($sformatf("%s: no dirty line was left in the cache at reset", what));
endtask

task automatic test_reset_traffic();
  bit [511:0] written[RT_DIRTY_LINES];
  int rounds = 2;
  void'($value$plusargs("RESET_ROUNDS=%d", rounds));

  for (int round = 0; round < rounds; round++) begin
    string what;
    what = $sformatf("reset round %0d", round);
    dt_set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
    rt_windows();
    commit_windows(10_000);
    hosts_backpressure(70, 70);
    hosts_outstanding(16, 16);
    dt_mem_ready(60, 40);
    rt_dirty_lines(written);

    // Traffic on every port, then reset with transactions open everywhere
    hosts_gaps(10, 10);
    hosts_late_w(20, 50);
    fork
      rt_traffic(0, 1000);
      rt_traffic(1, 1000);
      rt_traffic(2, 1000);
      rt_traffic(3, 1000);
    join_none
    wait_cycles(1000 + 300 * round);
    disable fork;
    $display("%s: reset at cycle %0d with %0d host transactions open", what, cycle,
             hosts_pending());
    if (hosts_pending() == 0) tb_fail($sformatf("%s: no transaction open at the reset", what));
    rt_reset_and_check(dt_reset_cycles(6 + 3 * round), what);
    rt_check_dirty(written, what);

    // The cache works again, checked by the model
    rt_windows();
    commit_windows(10_000);
    fork
      rt_traffic(0, 80);
      rt_traffic(1, 80);
      rt_traffic(2, 80);
      rt_traffic(3, 80);
    join
    hosts_wait_idle(100_000);
    dt_ref_from_memory = 1'b0;
  end
  dt_mem_ready(100, 0);
endtask

initial begin
  if (test_selected("reset_traffic")) begin
    wait_ready();
    test_reset_traffic();
    finish_test();
  end
end
