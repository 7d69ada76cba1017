// ============================================================================
// race_tests.svh : register writes racing stash bursts, directed
// ============================================================================

logic [31:0] rt_seq[CHANNELS];
bit rt_running = 1'b0;

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------

// Host reads and writes in the host window on ports 1 to 3 while the flag is up
task automatic rt_hosts_start();
  rt_running = 1'b1;
  for (int h = 1; h < HOSTS; h++) begin
    automatic int host = h;
    fork
      while (rt_running && !rc_stop) begin
        st_host_traffic(host, 4, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, pick(0, 30));
      end
    join_none
  end
endtask

task automatic rt_hosts_stop();
  rt_running = 1'b0;
  hosts_wait_idle(100_000);
endtask

// Bursts of the given channels, at most `queued` waiting in the source
task automatic rt_bursts(int count, logic [7:0] channels, int max_bytes, int queued);
  hly_stash_burst burst;
  int channel;
  int bytes;
  for (int i = 0; i < count; i++) begin
    do channel = pick(0, CHANNELS - 1); while (!channels[channel]);
    bytes = st_random_length();
    if (bytes > max_bytes) bytes = max_bytes;
    burst = st_burst(channel, rt_seq[channel], bytes);
    rt_seq[channel]++;
    burst.idle_before = pick(0, 99) < 20 ? pick(1, 30) : 0;
    st_send(burst);
    while (u_stash.pending() > queued) @(posedge clk);
  end
endtask

// Wait until `count` more bursts have had their last beat taken
task automatic rt_wait_taken(int count);
  int target;
  target = hly_model_stash_count() + count;
  while (hly_model_stash_count() < target && u_stash.pending() != 0) @(posedge clk);
endtask

// ----------------------------------------------------------------------------
// Checks after an episode
// ----------------------------------------------------------------------------

task automatic rt_settle(string what, int rings);
  rc_resolve(what);
  for (int ring = 0; ring < rings; ring++) begin
    logic [31:0] value;
    reg_read(16'h400 + 16'(32 * ring), value);
    if (value[0]) st_consume(ring, 256, what);
  end
  st_check_regs(what);
  st_check_errlog(what);
  st_errlog_clear();
endtask

// ----------------------------------------------------------------------------
// A ring disabled and enabled again with bursts in flight
// ----------------------------------------------------------------------------

task automatic test_race_ring_enable();
  int rounds = 12;
  int ring;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 1, 8'b0000_0011);
  st_ring(1, ST_RING1_MB, 2, 0, 8'b0000_0011);
  for (int c = 0; c < 2; c++) begin
    rt_seq[c] = 32'(c) << 20;
    st_channel(c, rt_seq[c], 1'b1);
  end
  st_errlog_clear();
  rt_hosts_start();

  for (int round = 0; round < rounds; round++) begin
    ring = round % 2;
    rc_begin();
    fork
      rt_bursts(24, 8'b0000_0011, 4096, 6);
      begin
        rt_wait_taken(pick(2, 10));
        st_ring_off(ring);
        wait_cycles(pick(0, 3) == 0 ? 0 : pick(1, 300));
        st_ring(ring, st_ring_base[ring], ring + 1, pick(0, 2), 8'b0000_0011);
      end
    join
    rt_settle($sformatf("ring enable round %0d", round), 2);
  end
  rt_hosts_stop();
  $display("ring enable: %0d episodes, %0d writes raced bursts", rc_episodes, rc_ambiguous);
  if (rc_ambiguous == 0) tb_fail("ring enable: no write met a burst in flight");
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------

initial begin
  if (test_selected("race_ring_enable")) begin
    wait_ready();
    test_race_ring_enable();
    st_finish_report();
    finish_test();
  end
end
