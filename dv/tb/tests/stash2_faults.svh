// ============================================================================
// stash2_faults.svh : target-3 fault mix on both stash ports at once
// ============================================================================

// Bursts of channels 0 to 3 of the port with 2% each of truncated,
// CRC-corrupt, reordered and duplicated bursts. The others, the originals of
// duplicates and the reordered ones are intact.
task automatic s2_fault_bursts(int port, int count, ref hly_stash_burst intact[$]);
  hly_stash_burst held[4];
  hly_stash_burst burst;
  int channel;
  int roll;
  for (int i = 0; i < count; i++) begin
    channel = pick(0, 3);
    burst = st_burst(channel, s2_seq[port][channel], st_random_length());
    s2_seq[port][channel]++;
    burst.idle_before = pick(0, 99) < 30 ? pick(1, 40) : 0;
    roll = pick(0, 99);
    if (roll < 2) begin
      add_stash_fault(burst, STASH_TRUNC);
    end else if (roll < 4) begin
      add_stash_fault(burst, STASH_CRC);
    end else if (roll < 6 && held[channel] == null) begin
      held[channel] = burst;
      intact.push_back(burst);
      continue;
    end else if (roll < 8) begin
      intact.push_back(burst);
      st_port_send(port, burst);
      burst = burst.copy();
      burst.idle_before = 0;
    end else begin
      intact.push_back(burst);
    end
    st_port_send(port, burst);
    if (held[channel] != null) begin
      st_port_send(port, held[channel]);
      held[channel] = null;
    end
    while (st_port_pending(port) > 8) @(posedge clk);
  end
  for (int c = 0; c < 4; c++) if (held[c] != null) st_port_send(port, held[c]);
endtask

// Intact bursts of a port that were not stored
function automatic int s2_lost_intact(int port, hly_stash_burst intact[$], string what);
  int lost = 0;
  foreach (intact[i]) begin
    if (intact[i].index >= 0 && hly_model_stash_port_field(port, intact[i].index, FIELD_STORED) == 1) begin
      continue;
    end
    lost++;
    if (lost <= 4) begin
      tb_fail($sformatf("%s: intact %s of port %0d not stored (class %0d reason %0d)", what,
                        intact[i].describe(), port,
                        hly_model_stash_port_field(port, intact[i].index, FIELD_CLASS),
                        hly_model_stash_port_field(port, intact[i].index, FIELD_REASON)));
    end
  end
  return lost;
endfunction

task automatic test_stash2_faults();
  localparam int LIMIT = 4000;
  hly_stash_burst intact0[$];
  hly_stash_burst intact1[$];
  int bursts = 1000;
  int policy[STASH_PORTS] = '{0, 0};
  int done_count;
  int lost;
  longint worst;
  logic [31:0] causes;
  bit sending[STASH_PORTS];
  void'($value$plusargs("BURSTS=%d", bursts));

  s2_setup(1, policy, 4);
  st_errlog_clear();
  hosts_backpressure(90, 90);
  sending = '{1'b1, 1'b1};
  fork
    // Each port with its own mix, and its own consumer
    begin
      s2_fault_bursts(0, bursts, intact0);
      st_port_wait_sent(0, 200_000, "stash2 faults");
      sending[0] = 1'b0;
    end
    begin
      s2_fault_bursts(1, bursts, intact1);
      st_port_wait_sent(1, 200_000, "stash2 faults");
      sending[1] = 1'b0;
    end
    while (sending[0] || sending[1]) begin
      st_port_consume(0, S2_RING[0], 128, "stash2 faults consumer 0");
      st_port_consume(1, S2_RING[1], 128, "stash2 faults consumer 1");
      wait_cycles(500);
    end

    // SRAM bit errors
    while (sending[0] || sending[1]) begin
      st_flip_random();
      wait_cycles(pick(100, 400));
    end

    // Host traffic into the host window
    while (sending[0] || sending[1]) begin
      st_host_traffic(1, 20, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    end
    while (sending[0] || sending[1]) begin
      st_host_traffic(2, 20, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    end
    while (sending[0] || sending[1]) begin
      st_host_traffic(3, 20, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    end
  join
  hosts_wait_idle(50_000);
  for (int port = 0; port < STASH_PORTS; port++) begin
    st_port_wait_quiet(port, 100_000, "stash2 faults");
    st_port_consume(port, S2_RING[port], 128, "stash2 faults consumer");
  end

  // Every record of both ports, no intact burst lost, the log of both
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_check_records(port, "stash2 faults");
    $display("stash2 faults port %0d: %s", port,
             st_summary_port(port, 0, hly_model_stash_port_count(port) - 1));
  end
  lost = s2_lost_intact(0, intact0, "stash2 faults") + s2_lost_intact(1, intact1, "stash2 faults");
  if (lost != 0) tb_fail($sformatf("stash2 faults: %0d intact bursts not stored", lost));
  st_check_regs("stash2 faults");
  s2_check_errlog("stash2 faults");
  for (int port = 0; port < STASH_PORTS; port++) begin
    causes = 32'(hly_model_stash_log_causes_of(port == 0 ? ERR_SRC_STASH : ERR_SRC_STASH1));
    if (!causes[ERR_STASH_PROTO]) begin
      tb_fail($sformatf("stash2 faults: no truncated burst of port %0d in the mix", port));
    end
  end

  worst = st_host_worst(done_count);
  $display("stash2 faults: %0d SRAM bit errors injected, %0d host transactions", st_flipped.num(),
           done_count);
  $display("stash2_faults_host_worst_latency_cycles=%0d", worst);
  if (worst > LIMIT) begin
    tb_fail($sformatf("stash2 faults: host transaction took %0d cycles, limit %0d", worst, LIMIT));
  end
  if (done_count == 0) tb_fail("stash2 faults: no host transaction completed");
endtask

initial begin
  if (test_selected("stash2_faults")) begin
    wait_ready();
    test_stash2_faults();
    st_finish_report();
    finish_test();
  end
end
