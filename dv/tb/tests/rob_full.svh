// ============================================================================
// rob_full.svh : a host port with every read transaction open
// ============================================================================

localparam int RF_READS = 64;
localparam int RF_EXTRA = 8;
localparam longint RF_SETTLE = 3000;

// Single-beat reads of distinct lines on one host with RREADY held low. The
// port must take at least 64 of them.
task automatic rf_fill(int h, addr_t base, output int accepted);
  hly_axi_txn txns[$];
  hly_axi_txn txn;
  hosts_backpressure(0, 100);
  for (int i = 0; i < RF_READS + RF_EXTRA; i++) begin
    txn = make_burst(1'b0, base + addr_t'(i) * 64, 8'd0, 3'd5, BURST_INCR, 6'(i % 16));
    txns.push_back(txn);
    host_push(h, txn);
  end
  wait_cycles(RF_SETTLE);

  // An AR handshake stamps its transaction
  accepted = 0;
  foreach (txns[i]) if (txns[i].t_addr != 0) accepted++;
  hosts_backpressure(100, 100);
  hosts_wait_idle(200_000);
endtask

task automatic test_rob_full();
  int accepted;
  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  commit_windows(10_000);
  hosts_outstanding(RF_READS + RF_EXTRA, 16);

  // Cold lines on host 0, then the same lines as hits on host 3
  rf_fill(0, 40'h00_0010_0000, accepted);
  $display("rob_full host 0: %0d of %0d reads taken with RREADY low", accepted, RF_READS + RF_EXTRA);
  if (accepted < RF_READS)
    tb_fail($sformatf("host 0 took %0d reads with RREADY low, expected %0d", accepted, RF_READS));
  rf_fill(3, 40'h00_0010_0000, accepted);
  $display("rob_full host 3: %0d of %0d reads taken with RREADY low", accepted, RF_READS + RF_EXTRA);
  if (accepted < RF_READS)
    tb_fail($sformatf("host 3 took %0d reads with RREADY low, expected %0d", accepted, RF_READS));
endtask

initial begin
  if (test_selected("rob_full")) begin
    wait_ready();
    test_rob_full();
    finish_test();
  end
end
