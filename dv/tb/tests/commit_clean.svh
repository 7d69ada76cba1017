// ============================================================================
// commit_clean.svh : commit that makes a window non-cacheable
// ============================================================================

// Lines written through window 0 are dirty in the cache when a commit makes
// the window non-cacheable. The commit must write them back and drop them
// before the swap, so memory holds them when the swap is seen and uncached
// reads return them. Window 1 stays cacheable, and its dirty lines must stay
// in the cache. Expected data is the data the test wrote.
task automatic test_commit_clean();
  localparam int unsigned LINES = 96;
  localparam addr_t BASE0 = 40'h00_0010_0000;
  localparam addr_t REMAP0 = 40'h00_1010_0000;
  localparam addr_t BASE1 = 40'h00_0020_0000;
  localparam addr_t REMAP1 = 40'h00_2010_0000;
  hly_axi_txn          writes0  [LINES];
  hly_axi_txn          writes1  [LINES];
  hly_axi_txn          txn;
  logic        [511:0] expected;
  logic        [ 31:0] value;
  int unsigned         written1;

  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  set_window(1, win_ctrl(1'b1, 0, 1'b0, 1, 1'b0, 1'b0), 20'h002, 20'h002, 20'h201);
  commit_windows(10_000);
  hosts_backpressure(100, 100);

  // Dirty lines in both windows, spread over the region so that many sets
  // hold several of them
  for (int unsigned line = 0; line < LINES; line++) begin
    writes0[line] =
        make_burst(1'b1, BASE0 + addr_t'(line * 37 % 4096) * 64, 8'd1, 3'd5, BURST_INCR, 6'(line));
    writes1[line] =
        make_burst(1'b1, BASE1 + addr_t'(line * 37 % 4096) * 64, 8'd1, 3'd5, BURST_INCR, 6'(line));
    host_push(int'(line % HOSTS), writes0[line]);
    host_push(int'((line + 1) % HOSTS), writes1[line]);
  end
  hosts_wait_idle(100_000);
  wait_cycles(500);

  // Window 0 becomes non-cacheable with the same translation
  set_window(0, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  commit_windows(100_000);

  for (int unsigned line = 0; line < LINES; line++) begin
    expected = {writes0[line].wdata[1], writes0[line].wdata[0]};
    if (hly_mem_img_pkg::mem_read_line(REMAP0 + addr_t'(line * 37 % 4096) * 64) !== expected)
      tb_fail($sformatf("window 0 line %0d not in memory at the swap", line));
  end
  written1 = 0;
  for (int unsigned line = 0; line < LINES; line++) begin
    expected = {writes1[line].wdata[1], writes1[line].wdata[0]};
    if (hly_mem_img_pkg::mem_read_line(REMAP1 + addr_t'(line * 37 % 4096) * 64) === expected)
      written1++;
  end
  if (written1 != 0)
    tb_fail($sformatf("%0d dirty lines of the cacheable window written back", written1));
  reg_read(16'h020, value);
  if (value[INT_MAINT_DONE] !== 1'b0) tb_fail("commit clean set MAINT_DONE");
  reg_read(16'h008, value);
  if (value[2] !== 1'b0) tb_fail("STATUS.MAINT_BUSY set after the commit");

  // Uncached reads see the written lines
  for (int unsigned line = 0; line < LINES; line += 5) begin
    txn =
        make_burst(1'b0, BASE0 + addr_t'(line * 37 % 4096) * 64, 8'd1, 3'd5, BURST_INCR, 6'(line));
    host_push(int'(line % HOSTS), txn);
    while (!txn.done) @(posedge clk);
    if (txn.resp[0] != 2'b00 || txn.rdata[0] != writes0[line].wdata[0] ||
        txn.rdata[1] != writes0[line].wdata[1]) begin
      tb_fail($sformatf("uncached read of window 0 line %0d differs from its write", line));
    end
  end

  // Cacheable again: the lines were dropped, so reads fetch them from memory,
  // and window 1 still returns its own writes
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  commit_windows(100_000);
  for (int unsigned line = 0; line < LINES; line += 3) begin
    for (int unsigned window = 0; window < 2; window++) begin
      txn = make_burst(
          1'b0,
          (window == 0 ? BASE0 : BASE1) + addr_t'(line * 37 % 4096) * 64,
          8'd1,
          3'd5,
          BURST_INCR,
          6'(line)
      );
      host_push(int'(line % HOSTS), txn);
      while (!txn.done) @(posedge clk);
      expected = window == 0 ? {writes0[line].wdata[1], writes0[line].wdata[0]} :
          {writes1[line].wdata[1], writes1[line].wdata[0]};
      if (txn.resp[0] != 2'b00 || {txn.rdata[1], txn.rdata[0]} != expected)
        tb_fail($sformatf("window %0d line %0d read back wrong after the commits", window, line));
    end
  end
endtask

initial begin
  if (test_selected("commit_clean")) begin
    wait_ready();
    test_commit_clean();
    finish_test();
  end
end
