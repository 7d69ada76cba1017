// ============================================================================
// maint_speed.svh : clean of a fully dirty cache with no other traffic
// ============================================================================

// Every line of the cache is written in full through window 0, which maps a
// contiguous region the size of the cache, so each set of each slice holds
// exactly WAYS lines. A clean of the whole cache must then finish within the
// specification's 50,000 cycles at full size (scaled by SETS for smaller
// builds), and memory must hold every written line afterwards.
task automatic test_maint_speed();
  localparam addr_t BASE = 40'h00_0010_0000;
  localparam addr_t REMAP = 40'h00_1010_0000;
  int unsigned         lines;
  int unsigned         size_mb;
  longint              bound;
  longint              start;
  longint              took;
  logic        [ 31:0] value;
  logic        [511:0] stored;
  logic        [511:0] expected;
  hly_axi_txn          txns       [];
  int unsigned         mismatches;

  lines   = SLICES * SETS * WAYS;
  size_mb = (lines * 64 + (1 << 20) - 1) >> 20;
  bound   = 50_000 * longint'(SETS) / 512;
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'(size_mb), 20'h101);
  commit_windows(10_000);
  hosts_backpressure(100, 100);

  // Fill: one full-line write per line, spread over the hosts
  txns = new[lines];
  for (int unsigned line = 0; line < lines; line++) begin
    txns[line] = make_burst(1'b1, BASE + addr_t'(line) * 64, 8'd1, 3'd5, BURST_INCR, 6'(line % 64));
    host_push(int'(line % HOSTS), txns[line]);
  end
  hosts_wait_idle(40 * longint'(lines));
  for (int unsigned line = 0; line < lines; line++) begin
    if (txns[line].resp[0] != 2'b00)
      tb_fail($sformatf("line %0d write answered %0d", line, txns[line].resp[0]));
  end
  $display("maint_speed: %0d lines written by cycle %0d", lines, cycle);

  // Clean of the whole cache
  @(posedge clk);
  start = cycle;
  reg_write(16'h700, 32'h8000_0009);
`ifdef HLY_TB_NETLIST
  $fatal(1, "maint_speed times the clean by a signal inside the RTL");
`else
  while (!u_dut.maint_done && cycle - start < 4 * bound) @(posedge clk);
`endif
  took = cycle - start;
`ifndef HLY_TB_NETLIST
  if (!u_dut.maint_done) tb_fail($sformatf("clean not done after %0d cycles", took));
`endif
  $display("maint_clean_full_cycles=%0d (%0d lines, %0d sets, bound %0d)", took, lines, SETS,
           bound);
  if (took > bound)
    tb_fail($sformatf("clean of a dirty cache took %0d cycles, bound %0d", took, bound));
  reg_read(16'h714, value);
  if (value[0] !== 1'b0) tb_fail("MAINT_STATUS.BUSY set after MAINT_DONE");
  reg_read(16'h020, value);
  if (value[INT_MAINT_DONE] !== 1'b1) tb_fail("MAINT_DONE cause not set");

  // Memory holds every line, each the two beats of its write
  mismatches = 0;
  for (int unsigned line = 0; line < lines; line++) begin
    stored   = hly_mem_img_pkg::mem_read_line(REMAP + addr_t'(line) * 64);
    expected = {txns[line].wdata[1], txns[line].wdata[0]};
    if (stored !== expected) begin
      mismatches++;
      if (mismatches <= 5) tb_fail($sformatf("line %0d not in memory after the clean", line));
    end
  end
  if (mismatches != 0) tb_fail($sformatf("%0d lines not in memory after the clean", mismatches));
endtask

initial begin
  if (test_selected("maint_speed")) begin
    wait_ready();
    test_maint_speed();
    finish_test();
  end
end
