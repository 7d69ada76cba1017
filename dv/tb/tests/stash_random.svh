// ============================================================================
// stash_random.svh : random stash configurations, faults and host traffic
// ============================================================================

// Bursts of random channels, lengths and faults, with duplicates and swaps
task automatic sr_random_bursts(int count, int fault_rate, bit big, ref logic [31:0] seq[PORT_CHANNELS]);
  hly_stash_burst burst;
  hly_stash_burst held;
  stash_fault_e kinds[6] = '{
      STASH_TRUNC,
      STASH_OVERLONG,
      STASH_CRC,
      STASH_PARTIAL,
      STASH_RESERVED,
      STASH_BAD_LENGTH
  };
  int channel;
  int roll;
  for (int i = 0; i < count; i++) begin
    channel = pick(0, 6);
    burst   = st_burst(channel, seq[channel], big ? 4096 : st_random_length());
    seq[channel] += (pick(0, 99) < 3) ? 32'(pick(2, 90)) : 32'd1;
    burst.idle_before = pick(0, 99) < 10 ? pick(1, 30) : 0;
    roll = pick(0, 99);
    if (roll < fault_rate) add_stash_fault(burst, kinds[pick(0, 5)]);
    st_send(burst);
    if (roll >= 95) st_send(burst.copy());
    if (held != null) begin
      st_send(held);
      held = null;
    end
    if (roll >= 90 && roll < 95) begin
      held = st_burst(channel, seq[channel], 64 * pick(1, 8));
      seq[channel]++;
      burst = st_burst(channel, seq[channel], 64 * pick(1, 8));
      seq[channel]++;
      st_send(burst);
    end
    while (u_stash.pending() > 8) @(posedge clk);
  end
  if (held != null) st_send(held);
endtask

task automatic test_stash_random();
  int rounds = 6;
  int policy[2];
  logic [7:0] map[2];
  logic [31:0] seq[PORT_CHANNELS];
  bit running;
  int first;
  void'($value$plusargs("ROUNDS=%d", rounds));

  st_setup(1'b0);
  for (int c = 0; c < PORT_CHANNELS; c++) seq[c] = $urandom;
  for (int round = 0; round < rounds; round++) begin
    string what;
    what   = $sformatf("random round %0d", round);
    first  = hly_model_stash_count();

    // Rings, policies and channels chosen while the port is quiet
    map[0] = '0;
    map[1] = '0;
    for (int c = 0; c < 6; c++) begin
      int choice;
      choice = pick(0, 4);
      if (choice < 2) map[choice][c] = 1'b1;
      else if (choice == 2) map[0][c] = 1'b1;
      else if (choice == 3) begin
        map[0][c] = 1'b1;
        map[1][c] = 1'b1;
      end
    end
    if (round > 0) begin
      st_ring_off(0);
      st_ring_off(1);
    end
    for (int ring = 0; ring < 2; ring++) policy[ring] = pick(0, 2);
    st_ring(0, ST_RING0_MB, 1, policy[0], map[0]);
    st_ring(1, ST_RING1_MB, pick(1, 2), policy[1], map[1] | 8'b0100_0000);
    for (int c = 0; c < PORT_CHANNELS; c++) begin
      int choice;
      choice = pick(0, 19);
      if (choice < 2) begin
        seq[c] = $urandom;
        st_resync(c, seq[c]);
      end else if (choice == 2) begin
        st_channel(c, seq[c], 1'b0);
      end else if (round == 0 || choice < 12) begin
        st_channel(c, seq[c], 1'b1);
      end
    end
    u_stash.set_bubbles(pick(0, 30));
    reg_write(16'h414, 32'(pick(0, 20000)));
    reg_write(16'h434, 32'(pick(0, 20000)));
    reg_write(16'h514, 32'(pick(0, 600)));
    $display("%s: policies %0d %0d, maps %b %b", what, policy[0], policy[1], map[0], map[1]);

    // Traffic, with a consumer beside it on backpressure rings
    running = 1'b1;
    fork
      begin
        bit big;
        int count;
        big   = pick(0, 2) == 0;
        count = big ? pick(900, 1200) : pick(100, 400);
        $display("%s: %0d bursts%s", what, count, big ? " of 4 KiB" : "");
        sr_random_bursts(count, big ? 10 : 15, big, seq);
        st_wait_sent(300_000, what);
        running = 1'b0;
      end
      while (running) begin
        for (int ring = 0; ring < 2; ring++) begin
          if (policy[ring] == 0) st_consume(ring, 256, what);
        end
        wait_cycles(pick(200, 2000));
      end
      while (running)
      st_host_traffic(1, 10, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
      while (running)
      st_host_traffic(2, 10, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    join
    st_wait_quiet(300_000, what);
    hosts_wait_idle(50_000);

    // Everything of the round read back, then both rings emptied
    st_check_regs(what);
    st_check_records(first, hly_model_stash_count() - 1, what);
    st_consume(0, 1024, what);
    st_consume(1, 1024, what);
    reg_write(16'h510, 32'(hly_model_stash_retired_count()));
    $display("%s: %s, lost %0d and %0d lines", what, st_summary(first, hly_model_stash_count() - 1
             ), hly_model_stash_ring(0, RING_LOST), hly_model_stash_ring(1, RING_LOST));
  end
  st_check_errlog("random");
endtask

initial begin
  if (test_selected("stash_random")) begin
    wait_ready();
    test_stash_random();
    st_finish_report();
    finish_test();
  end
end
