// ============================================================================
// target2.svh : idle read-hit latency from AR handshake to RVALID
// ============================================================================

task automatic test_target2();
  localparam longint LIMIT = 16;
  hly_axi_txn txn;
  longint latency[HOSTS];
  longint worst;

  set_window(0, win_ctrl(1'b1, 0, 1'b0, 0, 1'b0, 1'b0), 20'h001, 20'h001, 20'h101);
  commit_windows(10_000);
  hosts_backpressure(100, 100);

  // Install one line per host, then read it once
  for (int h = 0; h < HOSTS; h++) begin
    txn = make_burst(1'b1, 40'h00_0010_0000 + 40'(h * 'h1040), 8'd1, 3'd5, BURST_INCR, 6'(h));
    host_push(h, txn);
    while (!txn.done) @(posedge clk);
    if (txn.resp[0] != 2'b00)
      tb_fail($sformatf("host %0d line write answered %0d", h, txn.resp[0]));
    txn = make_burst(1'b0, 40'h00_0010_0000 + 40'(h * 'h1040), 8'd1, 3'd5, BURST_INCR, 6'(h));
    host_push(h, txn);
    while (!txn.done) @(posedge clk);
  end

  // One read on an idle block per host
  worst = 0;
  for (int h = 0; h < HOSTS; h++) begin
    wait_cycles(200);
    txn = make_burst(1'b0, 40'h00_0010_0000 + 40'(h * 'h1040), 8'd1, 3'd5, BURST_INCR, 6'(h));
    host_push(h, txn);
    while (!txn.done) @(posedge clk);
    latency[h] = txn.t_first - txn.t_addr;
    $display("target2 host %0d: AR handshake at %0d, first RVALID at %0d, %0d cycles", h,
             txn.t_addr, txn.t_first, latency[h]);
    if (latency[h] > worst) worst = latency[h];
  end

  $display("target2_read_hit_latency_cycles=%0d", worst);
  for (int h = 0; h < HOSTS; h++) begin
    if (latency[h] > LIMIT) begin
      tb_fail($sformatf("host %0d idle read hit took %0d cycles, limit %0d", h, latency[h], LIMIT));
    end
  end
endtask

initial begin
  if (test_selected("target2")) begin
    wait_ready();
    test_target2();
    finish_test();
  end
end
