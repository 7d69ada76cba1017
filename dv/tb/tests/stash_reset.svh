// ============================================================================
// stash_reset.svh : reset in the middle of stash traffic
// ============================================================================

// First TREADY after the last reset, and the end of the REC_CTRL enable
longint sr_first_tready = -1;
longint sr_rec_enabled = -1;
bit     sr_watch = 1'b0;

always @(posedge clk) begin
  if (sr_watch && rst_n && stash_tready && sr_first_tready < 0) sr_first_tready = cycle;
end

task automatic sr_traffic(int count, logic [31:0] first_seq, int port = 0);
  hly_stash_burst burst;
  for (int i = 0; i < count; i++) begin
    burst = st_burst(0, first_seq + 32'(i), st_random_length());
    st_port_send(port, burst);
  end
endtask

// With `both` set, port 1 stores into ring 1 beside port 0, and the burst
// presented in the first cycle after reset is port 1's
task automatic test_stash_reset(bit both = 0);
  hly_stash_burst early;
  logic [31:0] status;
  hly_axi_txn none[HOSTS][$];
  int ports;
  int early_port;
  ports = both ? 2 : 1;
  early_port = both ? 1 : 0;
  for (int round = 0; round < 2; round++) begin
    string what;
    int first[STASH_PORTS];
    what = $sformatf("stash reset round %0d%s", round, both ? ", both ports" : "");
    // Port 1's record ring stays enabled from the set-up after the last reset
    if (both && round == 0) st_setup_both(1'b0);
    else st_setup(1'b0);
    if (round > 0) begin
      st_ring_off(0);
      if (both) st_ring_off(1);
    end
    st_ring(0, ST_RING0_MB, 1, round, 8'b0000_0001);
    st_resync(0, 0);
    if (both) begin
      st_port_ring(1, 1, ST_RING1_MB, 2, 1 - round, 8'b0000_0001);
      st_resync(st_port_channel(1, 0), 0);
    end

    // Stash and host traffic, then reset with bursts in flight
    for (int p = 0; p < ports; p++) sr_traffic(200, 0, p);
    fork
      st_host_traffic(1, 200, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
      st_host_traffic(2, 200, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    join_none
    wait_cycles(3000 + 777 * round);
    disable fork;
    for (int p = 0; p < ports; p++) begin
      $display("%s: reset at cycle %0d, port %0d: %0d bursts taken, %0d waiting", what, cycle, p,
               hly_model_stash_port_count(p), st_port_pending(p));
      if (st_port_pending(p) == 0) begin
        tb_fail($sformatf("%s: no burst of port %0d left at the reset", what, p));
      end
    end

    // A burst presented in the first cycle after reset, held until the
    // record ring is enabled again
    early = st_burst(0, 32'h5000, 4096);
    st_rec_on = 1'b0;
    sr_first_tready = -1;
    sr_rec_enabled = -1;
    rst_n <= 1'b0;
    @(posedge clk);
    g_host[0].u_host.flush();
    g_host[1].u_host.flush();
    g_host[2].u_host.flush();
    g_host[3].u_host.flush();
    u_stash.flush();
    u_stash1.flush();
    hly_model_forget();
    dt_forget_windows();
    repeat (4 + 2 * round) @(posedge clk);
    @(negedge clk);
    dt_present_first_cycle(4'b0000, none);
    if (both) force u_stash1.i_rst_n = 1'b1;
    else force u_stash.i_rst_n = 1'b1;
    st_port_send(early_port, early);
    sr_watch = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (both) release u_stash1.i_rst_n;
    else release u_stash.i_rst_n;
    dt_check_first_apb(what);
    if (stash_tvalid !== 2'(1 << early_port)) begin
      tb_fail($sformatf("%s: TVALID %b, the early burst of port %0d alone expected", what,
                        stash_tvalid, early_port));
    end
    do reg_read(16'h008, status); while (!status[0]);
    wait_cycles(100);
    if (sr_first_tready >= 0) begin
      tb_fail($sformatf(
              "%s: TREADY at %0d before the record ring was enabled", what, sr_first_tready));
    end
    if (early.t_first >= 0)
      tb_fail({what, ": first beat taken before the record ring was enabled"});

    // Set-up with the channel enabled before the record ring
    hly_model_stash_on(1);
    if (both) begin
      dt_set_window(ST_WIN_REC1, win_ctrl(1'b1, 0, 1'b0, ST_REC_PART, 1'b0, 1'b0), ST_REC1_WIN_MB,
                    ST_REC1_WIN_MB, ST_REC1_MB);
    end
    st_setup_windows(1'b0);
    st_port_ring(early_port, early_port, both ? ST_RING1_MB : ST_RING0_MB, 1, 0, 8'b0000_0001);
    if (both) st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0001);
    for (int p = 0; p < ports; p++) begin
      st_channel(st_port_channel(p, 0), 32'h5000, 1'b1);
      first[p] = hly_model_stash_port_count(p);
    end
    if (both) st_port_rec_enable(1);
    st_rec_enable();
    sr_rec_enabled = cycle;
    st_port_wait_quiet(early_port, 50_000, what);
    sr_watch = 1'b0;
    $display("%s: first TREADY at %0d, record ring enabled by %0d, first beat at %0d", what,
             sr_first_tready, sr_rec_enabled, early.t_first);
    if (early.index != first[early_port]) begin
      tb_fail({what, ": the early burst was not the first after reset"});
    end
    for (int p = 0; p < ports; p++) sr_traffic(40, (p == early_port) ? 32'h5001 : 32'h5000, p);
    for (int p = 0; p < ports; p++) st_port_wait_quiet(p, 50_000, what);
    for (int p = 0; p < ports; p++) begin
      st_port_check_records(p, first[p], hly_model_stash_port_count(p) - 1, what);
      st_check_ring(p, 0, int'(hly_model_stash_ring(p, RING_FILL)), what);
    end
    st_check_regs(what);
    hosts_wait_idle(50_000);
  end
endtask

initial begin
  if (test_selected("stash_reset")) begin
    wait_ready();
    test_stash_reset();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("stash2_reset")) begin
    wait_ready();
    test_stash_reset(1'b1);
    st_finish_report();
    finish_test();
  end
end
