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

task automatic sr_traffic(int count, logic [31:0] first_seq);
  hly_stash_burst burst;
  for (int i = 0; i < count; i++) begin
    burst = st_burst(0, first_seq + 32'(i), st_random_length());
    st_send(burst);
  end
endtask

task automatic test_stash_reset();
  hly_stash_burst early;
  logic [31:0] status;
  hly_axi_txn none[HOSTS][$];
  for (int round = 0; round < 2; round++) begin
    string what;
    int first;
    what = $sformatf("stash reset round %0d", round);
    st_setup(1'b0);
    if (round > 0) st_ring_off(0);
    st_ring(0, ST_RING0_MB, 1, round, 8'b0000_0001);
    st_resync(0, 0);

    // Stash and host traffic, then reset with bursts in flight
    sr_traffic(200, 0);
    fork
      st_host_traffic(1, 200, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
      st_host_traffic(2, 200, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    join_none
    wait_cycles(3000 + 777 * round);
    disable fork;
    $display("%s: reset at cycle %0d, %0d bursts taken, %0d waiting", what, cycle,
             hly_model_stash_count(), u_stash.pending());
    if (u_stash.pending() == 0) tb_fail({what, ": no burst left at the reset"});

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
    hly_model_forget();
    dt_forget_windows();
    repeat (4 + 2 * round) @(posedge clk);
    @(negedge clk);
    dt_present_first_cycle(4'b0000, none);
    force u_stash.i_rst_n = 1'b1;
    st_send(early);
    sr_watch = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    release u_stash.i_rst_n;
    dt_check_first_apb(what);
    if (stash_tvalid !== 1'b1) tb_fail({what, ": the early burst is not presented"});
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
    st_setup_windows(1'b0);
    st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_0001);
    st_channel(0, 32'h5000, 1'b1);
    first = hly_model_stash_count();
    st_rec_enable();
    sr_rec_enabled = cycle;
    st_wait_quiet(50_000, what);
    sr_watch = 1'b0;
    $display("%s: first TREADY at %0d, record ring enabled by %0d, first beat at %0d", what,
             sr_first_tready, sr_rec_enabled, early.t_first);
    if (early.index != first) tb_fail({what, ": the early burst was not the first after reset"});
    sr_traffic(40, 32'h5001);
    st_wait_quiet(50_000, what);
    st_check_records(first, hly_model_stash_count() - 1, what);
    st_check_ring(0, 0, int'(hly_model_stash_ring(0, RING_FILL)), what);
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
