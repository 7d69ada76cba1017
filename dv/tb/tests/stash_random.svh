// ============================================================================
// stash_random.svh : random stash configurations, faults and host traffic
// ============================================================================

// Bursts of random channels, lengths and faults, with duplicates and swaps
task automatic sr_random_bursts(int count, int fault_rate, bit big, ref logic [31:0] seq[PORT_CHANNELS],
                                input int port = 0);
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
    st_port_send(port, burst);
    if (roll >= 95) st_port_send(port, burst.copy());
    if (held != null) begin
      st_port_send(port, held);
      held = null;
    end
    if (roll >= 90 && roll < 95) begin
      held = st_burst(channel, seq[channel], 64 * pick(1, 8));
      seq[channel]++;
      burst = st_burst(channel, seq[channel], 64 * pick(1, 8));
      seq[channel]++;
      st_port_send(port, burst);
    end
    while (st_port_pending(port) > 8) @(posedge clk);
  end
  if (held != null) st_port_send(port, held);
endtask

// With `both` set, rings 0 and 1 are handed between the ports at random
// each round, and both ports send at once
task automatic test_stash_random(bit both = 0);
  int rounds = 6;
  int ports;
  int policy[2];
  int owner[2];
  logic [7:0] map[2];
  logic [31:0] seq0[PORT_CHANNELS];
  logic [31:0] seq1[PORT_CHANNELS];
  bit running;
  int first[STASH_PORTS];
  int senders;
  void'($value$plusargs("ROUNDS=%d", rounds));
  ports = both ? 2 : 1;

  if (both) st_setup_both(1'b0);
  else st_setup(1'b0);
  for (int c = 0; c < PORT_CHANNELS; c++) begin
    seq0[c] = $urandom;
    seq1[c] = $urandom;
  end
  for (int round = 0; round < rounds; round++) begin
    string what;
    what = $sformatf("random round %0d", round);
    for (int p = 0; p < ports; p++) first[p] = hly_model_stash_port_count(p);

    // Rings, owners, policies and channels chosen while the ports are quiet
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
    owner[0] = both ? pick(0, 1) : 0;
    owner[1] = (both && pick(0, 3) != 0) ? 1 - owner[0] : owner[0];
    if (round > 0) begin
      st_ring_off(0);
      st_ring_off(1);
    end
    for (int ring = 0; ring < 2; ring++) policy[ring] = pick(0, 2);
    st_port_ring(owner[0], 0, ST_RING0_MB, 1, policy[0], map[0]);
    st_port_ring(owner[1], 1, ST_RING1_MB, pick(1, 2), policy[1], map[1] | 8'b0100_0000);
    for (int p = 0; p < ports; p++) begin
      for (int c = 0; c < PORT_CHANNELS; c++) begin
        int choice;
        logic [31:0] start;
        choice = pick(0, 19);
        if (choice < 2) begin
          start = $urandom;
          if (p == 0) seq0[c] = start;
          else seq1[c] = start;
          st_resync(st_port_channel(p, c), start);
        end else if (choice == 2) begin
          st_channel(st_port_channel(p, c), (p == 0) ? seq0[c] : seq1[c], 1'b0);
        end else if (round == 0 || choice < 12) begin
          st_channel(st_port_channel(p, c), (p == 0) ? seq0[c] : seq1[c], 1'b1);
        end
      end
      st_port_bubbles(p, pick(0, 30));
    end
    reg_write(16'h414, 32'(pick(0, 20000)));
    reg_write(16'h434, 32'(pick(0, 20000)));
    for (int p = 0; p < ports; p++) reg_write(st_rec_regs(p) + 16'h14, 32'(pick(0, 600)));
    $display("%s: policies %0d %0d, maps %b %b, owners %0d %0d", what, policy[0], policy[1],
             map[0], map[1], owner[0], owner[1]);

    // Traffic, with a consumer beside it on backpressure rings
    running = 1'b1;
    senders = ports;
    fork
      begin
        bit big;
        int count;
        big   = pick(0, 2) == 0;
        count = both ? (big ? pick(300, 400) : pick(100, 250)) :
            (big ? pick(900, 1200) : pick(100, 400));
        $display("%s: %0d bursts%s on port 0", what, count, big ? " of 4 KiB" : "");
        sr_random_bursts(count, big ? 10 : 15, big, seq0, 0);
        st_port_wait_sent(0, 300_000, what);
        senders--;
        if (senders == 0) running = 1'b0;
      end
      if (both) begin
        bit big;
        int count;
        big   = pick(0, 2) == 0;
        count = both ? (big ? pick(300, 400) : pick(100, 250)) :
            (big ? pick(900, 1200) : pick(100, 400));
        $display("%s: %0d bursts%s on port 1", what, count, big ? " of 4 KiB" : "");
        sr_random_bursts(count, big ? 10 : 15, big, seq1, 1);
        st_port_wait_sent(1, 300_000, what);
        senders--;
        if (senders == 0) running = 1'b0;
      end
      while (running) begin
        for (int ring = 0; ring < 2; ring++) begin
          if (policy[ring] == 0) st_port_consume(owner[ring], ring, 256, what);
        end
        wait_cycles(pick(200, 2000));
      end
      while (running)
      st_host_traffic(1, 10, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
      while (running)
      st_host_traffic(2, 10, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    join
    for (int p = 0; p < ports; p++) st_port_wait_quiet(p, 300_000, what);
    hosts_wait_idle(50_000);

    // Everything of the round read back, then both rings and record rings emptied
    st_check_regs(what);
    for (int p = 0; p < ports; p++) begin
      st_port_check_records(p, first[p], hly_model_stash_port_count(p) - 1, what);
    end
    st_port_consume(owner[0], 0, 1024, what);
    st_port_consume(owner[1], 1, 1024, what);
    for (int p = 0; p < ports; p++) begin
      reg_write(st_rec_regs(p) + 16'h10, 32'(hly_model_stash_port_retired_count(p)));
      $display("%s, port %0d: %s", what, p, st_summary_port(p, first[p],
                                                             hly_model_stash_port_count(p) - 1));
    end
    $display("%s: lost %0d and %0d lines", what, hly_model_stash_ring(0, RING_LOST),
             hly_model_stash_ring(1, RING_LOST));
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

initial begin
  if (test_selected("stash2_random")) begin
    wait_ready();
    test_stash_random(1'b1);
    st_finish_report();
    finish_test();
  end
end
