// ============================================================================
// stash2_spill.svh : pair rate of both ports with their rings spilling
// ============================================================================

// Offered rates are stepped down from 25.6 GB/s in steps of 1/20 of it. Each
// step settles, then must pass a window with TREADY never low on either
// port while a beat waits.
localparam int S2_SPILL_STEP = 44;
localparam int S2_SPILL_FLOOR = 44;

// Rings of 2 MiB each, four times the test build's cache
localparam int S2_SPILL_MBS = 2;

bit s2_consumers_on = 1'b0;
bit s2_consumers_idle = 1'b1;

// Both consumers move their pointers over what their producers passed, so
// the rings never fill and only the memory side can hold the ports
task automatic s2_consumers();
  s2_consumers_idle = 1'b0;
  while (s2_consumers_on) begin
    st_port_consume(0, S2_RING[0], 32, "stash2 spill consumer 0");
    st_port_consume(1, S2_RING[1], 32, "stash2 spill consumer 1");
    wait_cycles(1000);
  end
  s2_consumers_idle = 1'b1;
endtask

function automatic real s2_gbps(int unsigned pace);
  return real'(pace) / 1000.0 * 64.0 * 0.45;
endfunction

task automatic test_stash2_spill();
  longint warm = 12_000;
  longint settle = 2_000;
  longint window = 6_000;
  longint start;
  longint stalls[STASH_PORTS];
  longint first_stall;
  longint beats;
  longint span;
  real taken[STASH_PORTS];
  int policy[STASH_PORTS] = '{0, 0};
  int pace;
  int found = 0;
  void'($value$plusargs("WARM=%d", warm));
  void'($value$plusargs("WINDOW=%d", window));

  s2_setup(S2_SPILL_MBS, policy, 1);
  s2_consumers_on = 1'b1;
  fork
    s2_consumers();
  join_none

  // Both ports offered 25.6 GB/s until every line of the cache is dirty
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_set_pace(port, S2_PACE_FULL);
    s2_running[port] = 1'b1;
  end
  fork
    s2_stream(0, 4096, 4);
    s2_stream(1, 4096, 4);
  join_none
  wait_cycles(int'(warm / 2));
  start = cycle;
  wait_cycles(int'(warm / 2));
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_rate(port, start, beats, span);
    taken[port] = (span == 0) ? 0.0 : real'(beats) / real'(span);
  end
  $display("stash2 spill: offered 25.60 GB/s, taken %.2f and %.2f GB/s", taken[0] * 64.0 * 0.45,
           taken[1] * 64.0 * 0.45);

  // Step the offered rate down until a window passes without backpressure
  for (pace = S2_PACE_FULL; pace >= S2_SPILL_FLOOR; pace -= S2_SPILL_STEP) begin
    for (int port = 0; port < STASH_PORTS; port++) s2_set_pace(port, pace);
    wait_cycles(int'(settle));
    for (int port = 0; port < STASH_PORTS; port++) s2_count_stalls(port, 1'b1);
    start = cycle;
    wait_cycles(int'(window));
    for (int port = 0; port < STASH_PORTS; port++) begin
      stalls[port] = s2_stalls(port, first_stall);
      s2_rate(port, start, beats, span);
      taken[port] = (span == 0) ? 0.0 : real'(beats) / real'(span);
    end
    $display("stash2 spill: offered %.2f GB/s per port, TREADY low %0d and %0d cycles, taken %.2f and %.2f GB/s",
             s2_gbps(pace), stalls[0], stalls[1], taken[0] * 64.0 * 0.45, taken[1] * 64.0 * 0.45);
    if (stalls[0] == 0 && stalls[1] == 0) begin
      found = pace;
      break;
    end
  end
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_count_stalls(port, 1'b0);
    s2_running[port] = 1'b0;
  end
  if (found != 0) begin
    $display("stash2_spill_pair_rate_gbps=%.2f", s2_gbps(found));
  end else begin
    $display("stash2_spill_pair_rate_gbps=none above %.2f", s2_gbps(S2_SPILL_FLOOR));
  end

  // Records and data: every burst stored, every record as the model. The
  // consumers stop first, because the polls below share the APB master.
  for (int port = 0; port < STASH_PORTS; port++) st_port_wait_sent(port, 200_000, "stash2 spill");
  s2_consumers_on = 1'b0;
  wait (s2_consumers_idle);
  for (int port = 0; port < STASH_PORTS; port++) st_port_wait_quiet(port, 200_000, "stash2 spill");
  for (int port = 0; port < STASH_PORTS; port++) begin
    s2_check_records(port, "stash2 spill");
    s2_check_stored(port, "stash2 spill");
    s2_check_tail(port, "stash2 spill");
  end
  st_check_regs("stash2 spill");
endtask

initial begin
  if (test_selected("stash2_spill")) begin
    wait_ready();
    test_stash2_spill();
    st_finish_report();
    finish_test();
  end
end
