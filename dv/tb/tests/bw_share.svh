// ============================================================================
// bw_share.svh : returned fills in the MSHR cap of a loaded slice
// ============================================================================

// Host reads inside the aimed slice, from its input to its answer, by
// partition. Hosts 0 and 1 carry A alone and hosts 2 and 3 carry B alone.
longint bw_share_inside      [2];
longint bw_share_inside_most [2];
longint bw_share_answered    [2];

always @(posedge clk) begin
`ifndef HLY_TB_NETLIST
  int side;
  if (!rst_n) begin
    bw_share_inside = '{0, 0};
  end else begin
    if (u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_host_valid &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_host_ready &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_host_req.op == OP_READ) begin
      side = (int'(u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_host_req.src) < 2) ? 0 : 1;
      bw_share_inside[side]++;
      if (bw_share_inside[side] > bw_share_inside_most[side]) begin
        bw_share_inside_most[side] = bw_share_inside[side];
      end
    end
    if (u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_rsp_valid &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_rsp_ready &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_rsp.src < SRC_W'(HOSTS)) begin
      side = (int'(u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_rsp.src) < 2) ? 0 : 1;
      bw_share_inside[side]--;
      bw_share_answered[side]++;
    end
  end
`endif
end

// Partition A stays in MODE off and reads one line at a time from hosts 0
// and 1 into one slice as fast as the slice answers, beside target-1 stash
// traffic and B reading new lines at 40% of each port. A is never held at
// memory, so the at-cap bit of A at that slice can only come from A's
// returned fills waiting at issue.
task automatic test_bw_share_cap();
  string what = "bw_share_cap";
  longint idle_beats;
  longint busy_beats;
  longint idle_answered;
  longint busy_answered;
  longint answered_mark;
  longint a_lines[MEM_PORTS];
  longint at_cap_earlier;
  longint idle_start;
  longint busy_start;
  real mean;
  longint worst;
  int count;
  real change;

  bw_windows();
  bw_stash_setup(0, BW_RING_MBS);
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  bw_set(BW_PART_A, BW_OFF, 410, 64);
  bw_stash_start();
  for (int h = 2; h < HOSTS; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_B_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 20, 2);
    join_none
  end

  // B with A idle
  wait_cycles(BW_SETTLE);
  idle_start    = cycle;
  answered_mark = bw_share_answered[1];
  bw_measure(4'b1100, BW_PHASE, idle_beats);
  idle_answered = bw_share_answered[1] - answered_mark;
  bw_latency(2, idle_start, cycle, mean, worst, count);
  $display("%s: A idle, B %0d beats in %0d cycles (%.3f lines per cycle), %0d lines of B answered by slice %0d, host 2 mean latency %.1f worst %0d over %0d reads",
           what, idle_beats, BW_PHASE, real'(idle_beats) / 2.0 / real'(BW_PHASE), idle_answered,
           BW_COLUMN_SLICE, mean, worst, count);
`ifndef HLY_TB_NETLIST
  hly_tb_issue_stats_pkg::report({what, ", A idle"});
`endif

  // A reading into one slice
  for (int h = 0; h < 2; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      bw_column(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, BW_COLUMN_SLICE, 4);
    join_none
  end
  wait_cycles(BW_SETTLE);
  for (int m = 0; m < MEM_PORTS; m++) a_lines[m] = bw_rd_lines[m][BW_PART_A];
  at_cap_earlier          = bw_at_cap_cycles;
  bw_share_inside_most[0] = bw_share_inside[0];
  bw_share_inside_most[1] = bw_share_inside[1];
  busy_start              = cycle;
  answered_mark           = bw_share_answered[1];
  bw_measure(4'b1100, BW_PHASE, busy_beats);
  busy_answered = bw_share_answered[1] - answered_mark;
  bw_latency(2, busy_start, cycle, mean, worst, count);
  $display("%s: A busy, B %0d beats in %0d cycles (%.3f lines per cycle), %0d lines of B answered by slice %0d, host 2 mean latency %.1f worst %0d over %0d reads",
           what, busy_beats, BW_PHASE, real'(busy_beats) / 2.0 / real'(BW_PHASE), busy_answered,
           BW_COLUMN_SLICE, mean, worst, count);
  for (int m = 0; m < MEM_PORTS; m++) begin
    $display("%s: A sent %0d lines at port %0d in the same %0d cycles", what,
             bw_rd_lines[m][BW_PART_A] - a_lines[m], m, BW_PHASE);
  end
  $display("%s: slice %0d held A at its MSHR cap in %0d of %0d cycles, at most %0d reads of A and %0d of B inside it",
           what, BW_COLUMN_SLICE, bw_at_cap_cycles - at_cap_earlier, BW_PHASE,
           bw_share_inside_most[0], bw_share_inside_most[1]);
  change = 100.0 * (real'(busy_beats) - real'(idle_beats)) / real'(idle_beats);
  $display("%s: B read throughput changed by %.2f%% with A busy", what, change);
  $display("%s: stash TREADY low with a beat waiting in %0d cycles so far", what,
           u_stash.stall_cycles);
`ifndef HLY_TB_NETLIST
  hly_tb_issue_stats_pkg::report({what, ", A busy"});
`endif

  // Returned fills of A at the cap
  if (bw_at_cap_cycles == at_cap_earlier) begin
    tb_fail($sformatf("%s: A in MODE off never reached the MSHR cap of slice %0d", what,
                      BW_COLUMN_SLICE));
  end

  // B still served, at the aimed slice as well
  if (idle_beats == 0 || change < -2.0 || change > 2.0) begin
    tb_fail($sformatf("%s: B read throughput changed by %.2f%% with A busy, limit 2%%", what,
                      change));
  end
  if (busy_answered == 0) begin
    tb_fail($sformatf("%s: no read of B answered by slice %0d with A busy", what,
                      BW_COLUMN_SLICE));
  end

  for (int h = 0; h < HOSTS; h++) bw_run[h] = 1'b0;
  bw_stash_finish(what);
  bw_stop_all(what);
  bw_check_counters(what);
endtask

initial begin
  if (test_selected("bw_share_cap")) begin
    wait_ready();
    test_bw_share_cap();
    finish_test();
  end
end
