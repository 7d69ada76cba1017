// ============================================================================
// stash2_target.svh : both stash ports at 25.6 GB/s beside host reads
// ============================================================================

// Lines of each ring read back at the end, the newest of the ring
localparam int S2_TAIL_LINES = 256;

// Stall counts of both ports, read before the counters stop, and each port's
// rate over its bursts from `start` on
task automatic s2_report_rate(string what, longint start, bit strict);
  longint stalls;
  longint first_stall;
  longint beats;
  longint span;
  for (int port = 0; port < STASH_PORTS; port++) begin
    stalls = s2_stalls(port, first_stall);
    s2_rate(port, start, beats, span);
    $display("%s: port %0d took %0d bursts, %0d beats in %0d cycles, %.2f GB/s at 450 MHz", what,
             port, hly_model_stash_port_count(port), beats, span,
             span == 0 ? 0.0 : real'(beats) * 64.0 * 0.45 / real'(span));
    $display("%s_port%0d_tready_low_cycles=%0d", what, port, stalls);
    if (stalls != 0) $display("%s: port %0d first stalled at cycle %0d", what, port, first_stall);
    if (!strict) continue;
    if (stalls != 0) begin
      tb_fail($sformatf("%s: port %0d TREADY low in %0d cycles with a beat waiting, first at %0d",
                        what, port, stalls, first_stall));
    end
    if (span == 0 || real'(beats) / real'(span) < 0.88) begin
      tb_fail($sformatf("%s: port %0d below 25.6 GB/s (%0d beats in %0d cycles)", what, port,
                        beats, span));
    end
  end
endtask

// The newest lines of a port's ring against the model
task automatic s2_check_tail(int port, string what);
  longint resv;
  longint entries;
  longint fill;
  int count;
  entries = hly_model_stash_ring(S2_RING[port], RING_ENTRIES);
  resv = hly_model_stash_ring(S2_RING[port], RING_RESERVED);
  fill = hly_model_stash_ring(S2_RING[port], RING_FILL);
  count = (fill < S2_TAIL_LINES) ? int'(fill) : S2_TAIL_LINES;
  if (count == 0) begin
    tb_fail($sformatf("%s: ring %0d of port %0d holds no line", what, S2_RING[port], port));
    return;
  end
  st_check_ring(S2_RING[port], int'((resv[23:0] + entries - count) % entries), count,
                $sformatf("%s port %0d", what, port));
endtask

// ----------------------------------------------------------------------------
// Both ports at the target-1 rate, each into its own overwrite ring
// ----------------------------------------------------------------------------

// A 1 MiB ring fills four ways of eight slices only at 512 sets. In a
// smaller build the rings spill to memory, where the rate is not a target,
// so the entries of this test run at full size.

task automatic test_stash2_target();
  longint cycles = 20_000;
  longint start;
  longint worst;
  int done_count;
  int policy[STASH_PORTS] = '{1, 1};
  void'($value$plusargs("CYCLES=%d", cycles));

  // Four ways for each ring's partition, the records and the host reads
  reg_write(16'h040 + 16'(4 * S2_RING_PART[0]), 32'h0000_000F);
  reg_write(16'h040 + 16'(4 * S2_RING_PART[1]), 32'h0000_00F0);
  reg_write(16'h040 + 16'(4 * ST_REC_PART), 32'h0000_0F00);
  reg_write(16'h040 + 16'(4 * S2_HOST_PART), 32'h0000_F000);
  s2_setup(1, policy, 1);

  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_set_pace(port, S2_PACE_FULL);
    s2_count_stalls(port, 1'b1);
    s2_running[port] = 1'b1;
  end
  start = cycle;
  s2_hosts_start();
  fork
    s2_stream(0, 4096, 4);
    s2_stream(1, 4096, 4);
    begin
      wait_cycles(int'(cycles));
      s2_running[0] = 1'b0;
      s2_running[1] = 1'b0;
    end
  join
  for (int port = 0; port < STASH_PORTS; port++) st_port_wait_sent(port, 50_000, "stash2 target");
  s2_hosts_stop();
  s2_report_rate("stash2_target", start, 1'b1);
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_count_stalls(port, 1'b0);
    st_port_wait_quiet(port, 100_000, "stash2 target");
  end

  worst = st_host_worst(done_count);
  $display("stash2 target: %0d host reads, worst latency %0d cycles", done_count, worst);
  if (done_count == 0) tb_fail("stash2 target: no host read completed");
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_check_records(port, "stash2 target");
    s2_check_stored(port, "stash2 target");
    s2_check_tail(port, "stash2 target");
  end
  st_check_regs("stash2 target");
endtask

initial begin
  if (test_selected("stash2_target")) begin
    wait_ready();
    test_stash2_target();
    st_finish_report();
    finish_test();
  end
end
