// ============================================================================
// stash2_iso.svh : port 1 at full rate while port 0 is held
// ============================================================================

typedef enum int {
  S2_HOLD_RING,
  S2_HOLD_REC,
  S2_HOLD_COMMIT
} s2_hold_e;

// Bursts queued on port 0 beyond what its ring or record ring takes, enough
// to fill the staging buffer and the receiver and keep a beat waiting
localparam int S2_EXTRA_4K = 16;
localparam int S2_EXTRA_64 = 1000;

// Bursts of port 0 after it resumes
localparam int S2_RESUME_BURSTS = 32;

// Cycles from port 0's wait to the start of the hold that judges port 1
localparam int S2_SETTLE = 2000;

// A line of port 0's ring window beyond its ring, which a held read keeps
// in flight to hold a commit
localparam logic [19:0] S2_HELD_MB_OFFSET = 20'h6;

// ----------------------------------------------------------------------------
// Port 0's traffic
// ----------------------------------------------------------------------------

// Bursts of port 0, at most eight waiting in its source, or all queued at
// once while the port is held
task automatic s2_port0_bursts(int count, int bytes, bit paced);
  for (int i = 0; i < count; i++) begin
    st_port_send(0, st_burst(0, s2_seq[0][0], bytes));
    s2_seq[0][0]++;
    while (paced && st_port_pending(0) > 8) @(posedge clk);
  end
endtask

function automatic int unsigned s2_mem_reads_open();
  return g_mem[0].u_mem.get_rd_outstanding() + g_mem[1].u_mem.get_rd_outstanding();
endfunction

// Poll port 0's REC_PROD until `count` of its bursts have retired
task automatic s2_wait_retired(int count, longint limit, string what);
  longint start;
  start = cycle;
  do begin
    st_port_poll_retired(0, what);
    if (cycle - start > limit) begin
      tb_fail($sformatf("%s: %0d of %0d bursts of port 0 retired after %0d cycles", what,
                        hly_model_stash_port_retired_count(0), count, limit));
      return;
    end
    wait_cycles(50);
  end while (hly_model_stash_port_retired_count(0) < count);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------

task automatic test_stash2_iso(s2_hold_e hold);
  longint hold_cycles = 50_000;
  longint hold_start;
  longint stalls;
  longint first_stall;
  longint held_stalls;
  int policy[STASH_PORTS] = '{0, 1};
  int filled;
  int ring_mbs;
  int retired_at_hold;
  string what;
  logic [31:0] status;
  logic [31:0] value;
  hly_axi_txn held;
  addr_t held_addr;
  addr_t held_xlated;
  void'($value$plusargs("HOLD=%d", hold_cycles));
  what = (hold == S2_HOLD_RING) ? "stash2_iso_ring" :
      (hold == S2_HOLD_REC) ? "stash2_iso_rec" : "stash2_iso_commit";

  // Port 0's ring is just big enough for what it must hold before the wait
  ring_mbs = (hold == S2_HOLD_RING) ? 1 : 2;
  s2_setup(ring_mbs, policy, 1);

  // Port 1 at 25.6 GB/s from the start to the end
  s2_set_pace(1, S2_PACE_FULL);
  s2_count_stalls(1, 1'b1);
  s2_running[1] = 1'b1;
  fork
    s2_stream(1, 4096, 4);
  join_none

  // Port 0 runs until it waits: its ring full, its record ring full, or its
  // ring window held by a commit
  s2_set_pace(0, S2_PACE_FULL);
  case (hold)
    S2_HOLD_RING: begin
      filled = int'(hly_model_stash_ring(S2_RING[0], RING_ENTRIES)) / 64;
      s2_port0_bursts(filled, 4096, 1'b1);
      s2_wait_retired(filled, 100_000, what);
      s2_port0_bursts(S2_EXTRA_4K, 4096, 1'b0);
    end
    S2_HOLD_REC: begin
      filled = 16384;
      s2_port0_bursts(filled, 64, 1'b1);
      s2_wait_retired(filled, 200_000, what);
      s2_port0_bursts(S2_EXTRA_64, 64, 1'b0);
    end
    default: begin
      filled = 64;
      s2_port0_bursts(filled, 4096, 1'b1);
      s2_wait_retired(filled, 50_000, what);

      // A read of the ring window that memory holds keeps the commit pending
      held_addr   = {S2_RING_MB[0] + S2_HELD_MB_OFFSET, 20'h0};
      held_xlated = {S2_RING_MB[0] + S2_HELD_MB_OFFSET + ST_REMAP_OFFSET, 20'h0};
      g_mem[0].u_mem.set_rd_hold_range(held_xlated, held_xlated + 63);
      g_mem[1].u_mem.set_rd_hold_range(held_xlated, held_xlated + 63);
      held = make_burst(1'b0, held_addr, 8'd1, 3'd5, BURST_INCR, 6'd1);
      host_push(st_reader, held);
      while (s2_mem_reads_open() == 0) @(posedge clk);

      // The NT bit changes nothing that a record or a ring line shows
      dt_set_window(S2_WIN_RING[0], st_ring_win_ctrl(S2_RING[0], 1'b0, S2_RING_PART[0]) | 32'h800,
                    S2_RING_MB[0], S2_RING_MB[0] + 20'(S2_RING_MAX_MBS - 1),
                    S2_RING_MB[0] + ST_REMAP_OFFSET);
      reg_write(16'h00C, 32'h1);
      s2_port0_bursts(S2_EXTRA_4K, 4096, 1'b0);
    end
  endcase

  // The hold: port 0 waits with a beat at its port, port 1 is never held.
  // Port 1 is judged after S2_SETTLE cycles, once the load of both ports
  // before the hold has drained.
  wait_cycles(S2_SETTLE);
  st_port_poll_retired(0, what);
  retired_at_hold = hly_model_stash_port_retired_count(0);
  s2_count_stalls(0, 1'b1);
  stalls = s2_stalls(1, first_stall);
  $display("%s: port 0 waits from cycle %0d with %0d bursts retired, port 1 stalled %0d cycles before",
           what, cycle, retired_at_hold, stalls);
  s2_count_stalls(1, 1'b1);
  hold_start = cycle;
  wait_cycles(int'(hold_cycles));
  held_stalls = s2_stalls(0, first_stall);
  stalls = s2_stalls(1, first_stall);
  st_port_poll_retired(0, what);
  $display("%s: port 0 held %0d cycles, TREADY low with a beat in %0d of them, %0d bursts retired",
           what, cycle - hold_start, held_stalls, hly_model_stash_port_retired_count(0));
  $display("%s_port1_tready_low_cycles=%0d over the %0d cycles of the hold", what, stalls,
           cycle - hold_start);
  if (hly_model_stash_port_retired_count(0) != retired_at_hold) begin
    tb_fail($sformatf("%s: port 0 retired %0d bursts while it should wait", what,
                      hly_model_stash_port_retired_count(0) - retired_at_hold));
  end
  if (held_stalls < (cycle - hold_start) / 2) begin
    tb_fail($sformatf("%s: port 0 stalled only %0d of %0d cycles, so it was not held", what,
                      held_stalls, cycle - hold_start));
  end
  if (hold == S2_HOLD_COMMIT) begin
    reg_read(16'h008, status);
    if (!status[1]) tb_fail($sformatf("%s: commit done while the read was held", what));
    if (held.done) tb_fail($sformatf("%s: held read done while memory held it", what));
  end
  if (stalls != 0) begin
    tb_fail($sformatf("%s: port 1 TREADY low in %0d cycles of the hold with a beat waiting, first at %0d",
                      what, stalls, first_stall));
  end

  // The consumer moves, or memory lets the read go, and port 0 resumes
  case (hold)
    S2_HOLD_RING: begin
      st_port_consume(0, S2_RING[0], 512, what);
    end
    S2_HOLD_REC: begin
      rc_port_check_records(0, 0, filled - 1, {what, " before the consumer"});
      reg_read(16'h50C, value);
      reg_write(16'h510, value);
    end
    default: begin
      g_mem[0].u_mem.clear_holds();
      g_mem[1].u_mem.clear_holds();
      dt_wait_done(held, 20_000, {what, " held read"});
      do reg_read(16'h008, status); while (status[1]);
      hly_model_commit_done();
    end
  endcase

  // Port 0 drains its backlog above the pace of port 1, so port 1's stalls
  // after the hold are reported and not judged
  s2_count_stalls(1, 1'b1);
  hold_start = cycle;
  s2_port0_bursts(S2_RESUME_BURSTS, 4096, 1'b1);
  st_port_wait_quiet(0, 100_000, what);
  s2_running[1] = 1'b0;
  st_port_wait_sent(1, 50_000, what);
  stalls = s2_stalls(1, first_stall);
  $display("%s: port 1 TREADY low in %0d of the %0d cycles after the hold", what, stalls,
           cycle - hold_start);
  s2_count_stalls(0, 1'b0);
  s2_count_stalls(1, 1'b0);
  st_port_wait_quiet(1, 100_000, what);

  // Every record of both ports, port 0's bursts all stored
  if (hold == S2_HOLD_REC) begin
    rc_port_check_records(0, filled, hly_model_stash_port_count(0) - 1, what);
  end else begin
    s2_check_records(0, what);
  end
  s2_check_records(1, what);
  s2_check_stored(0, what);
  s2_check_tail(0, what);
  s2_check_tail(1, what);
  st_check_regs(what);
endtask

initial begin
  if (test_selected("stash2_iso_ring")) begin
    wait_ready();
    test_stash2_iso(S2_HOLD_RING);
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("stash2_iso_rec")) begin
    wait_ready();
    test_stash2_iso(S2_HOLD_REC);
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("stash2_iso_commit")) begin
    wait_ready();
    test_stash2_iso(S2_HOLD_COMMIT);
    st_finish_report();
    finish_test();
  end
end
