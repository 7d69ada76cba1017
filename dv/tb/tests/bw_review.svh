// ============================================================================
// bw_review.svh : cases of the bandwidth regulation review
// ============================================================================

// ----------------------------------------------------------------------------
// Ring partition hard while its stash lines are written back
// ----------------------------------------------------------------------------

// The ring is larger than the cache, so target-1 bursts evict older ring
// lines and their write-backs run far above the write budget. The consumer
// reads evicted lines at half the read budget, and must keep that pace
// because reads and writes have separate buckets. It then reads as fast as
// its host allows, and the ring's fills must keep to the read bucket.
task automatic test_bw_ring_writeback();
  localparam longint RUN = 40_000;
  localparam int GAP = 80;
  localparam longint GREEDY = 20_000;
  localparam int BEHIND = 4096;
  longint limit;
  longint start;
  longint measure_start;
  longint beats_earlier;
  longint beats;
  longint wr_earlier;
  longint wr_lines;
  longint offered;
  real mean;
  longint worst;
  int count;
  int line;
  hly_axi_txn txn;

  bw_windows();
  bw_stash_setup(0, BW_RING_MBS);
  bw_host_outstanding(0, 16, 16);
  bw_set(BW_PART_RING, BW_HARD, 410, 64);
  bw_stash_start();

  // Wait until the first lines are long evicted
  wait_cycles(12_000);
  start = cycle;
  line  = 0;
  fork
    // 512 bytes every 80 cycles is 0.1 lines per cycle, half the read budget
    while (cycle - start < RUN) begin
      while (host_queued(0) >= 2) @(posedge clk);
      txn = make_burst(1'b0, {BW_RING_MB, 20'h0} + addr_t'(64 * line), 8'd15, 3'd5, BURST_INCR,
                       6'(pick(0, 15)));
      host_push(0, txn);
      bw_txns[0].push_back(txn);
      line += 8;
      wait_cycles(GAP);
    end
    begin
      wait_cycles(RUN / 4);
      measure_start = cycle;
      beats_earlier = bw_host_beats(0);
      wr_earlier    = bw_wr_lines[0][BW_PART_RING] + bw_wr_lines[1][BW_PART_RING];
      wait_cycles(RUN / 2);
      beats    = bw_host_beats(0) - beats_earlier;
      wr_lines = bw_wr_lines[0][BW_PART_RING] + bw_wr_lines[1][BW_PART_RING] - wr_earlier;
    end
  join
  offered = 2 * 8 * (RUN / 2) / GAP;
  bw_latency(0, measure_start, measure_start + RUN / 2, mean, worst, count);
  $display("bw_ring_writeback: consumer %0d of %0d offered beats in %0d cycles, mean latency %.1f worst %0d",
           beats, offered, RUN / 2, mean, worst);
  $display("bw_ring_writeback: %0d ring write-back lines in the same cycles (%.3f per cycle, write budget %.3f)",
           wr_lines, real'(wr_lines) / real'(RUN / 2), 2.0 * 410.0 / real'(BW_REFILL_ONE));
  if (real'(beats) < 0.95 * real'(offered)) begin
    tb_fail($sformatf("bw_ring_writeback: consumer read %0d of %0d offered beats", beats, offered));
  end
  if (real'(wr_lines) < 2.0 * real'(RUN / 2) * 410.0 / real'(BW_REFILL_ONE)) begin
    tb_fail("bw_ring_writeback: ring write-backs did not exceed the write budget");
  end

  // Reads well behind the producer, as many as host 0 takes
  bw_arm_window(BW_PART_RING, GREEDY);
  limit = (longint'(64 + BW_OVERSHOOT_LINES + 4) * BW_REFILL_ONE) / 410 + 2 * GREEDY;
  start = cycle;
  while (!(bw_win_done[0][BW_PART_RING] && bw_win_done[1][BW_PART_RING])) begin
    if (cycle - start > limit) begin
      tb_fail($sformatf("bw_ring_writeback: read window not complete after %0d cycles", limit));
      break;
    end
    if (host_queued(0) < 4 && longint'(line + 8 + BEHIND) < longint'(bw_stash_bursts) * 64) begin
      txn = make_burst(1'b0, {BW_RING_MB, 20'h0} + addr_t'(64 * line), 8'd15, 3'd5, BURST_INCR,
                       6'(pick(0, 15)));
      host_push(0, txn);
      bw_txns[0].push_back(txn);
      line += 8;
    end
    @(posedge clk);
  end
  for (int m = 0; m < MEM_PORTS; m++) begin
    bw_ceiling_check("bw_ring_writeback reads at full speed", m, bw_win_lines[m][BW_PART_RING],
                     GREEDY, 410, 64);
  end
  bw_stash_finish("bw_ring_writeback");
  bw_stop_all("bw_ring_writeback");
  bw_check_counters("bw_ring_writeback");
endtask

// ----------------------------------------------------------------------------
// Overwrite ring whose producer writes a line with a held fill
// ----------------------------------------------------------------------------

// A 1 MiB overwrite ring wraps over lines evicted on the previous lap. The
// ring partition is hard at RATE 1, so the consumer's reads of lines ahead of
// the producer are held, and the producer's write parks on each held fill.
// The parked stash write makes the MSHR exempt, so the stash never stops and
// every read completes soon after the producer reaches its line. A read that
// completes in under AHEAD / 2 cycles, long before the producer can reach its
// line at the stash's pace, was a hit or was sent on the bucket's own lines.
// Reads often share a line, so lines are counted rather than reads.
task automatic test_bw_overwrite_held();
  localparam int AHEAD = 1500;
  localparam int READS = 120;
  localparam longint ENTRIES = 16384;
  hly_axi_txn reads[$];
  longint pushed[$];
  longint targets[$];
  bit lines[longint];
  bit early_lines[longint];
  longint phase_start;
  longint hits;
  longint early_most;
  longint produced;
  longint target;
  int late = 0;
  longint worst = 0;
  longint run_end;
  longint fills_earlier;
  longint fills;

  bw_windows();
  bw_stash_setup(1, 1);
  bw_host_outstanding(1, 16, 16);
  bw_hold_exempt[BW_PART_RING] = 1'b1;
  bw_set(BW_PART_RING, BW_HARD, 1, 1);
  bw_stash_start();

  // Into the second lap
  while (longint'(bw_stash_bursts) * 64 < ENTRIES + 4096) @(posedge clk);

  // Reads of single lines a little ahead of the producer
  fills_earlier = bw_rd_total(BW_PART_RING);
  phase_start   = cycle;
  for (int k = 0; k < READS; k++) begin
    hly_axi_txn txn;
    produced = longint'(bw_stash_bursts) * 64;
    target   = (produced + AHEAD) % ENTRIES;
    txn = make_burst(1'b0, {BW_RING_MB, 20'h0} + addr_t'(64 * target), 8'd1, 3'd5, BURST_INCR,
                     6'(k % 16));
    host_push(1, txn);
    reads.push_back(txn);
    pushed.push_back(cycle);
    targets.push_back(target);
    wait_cycles(40);
  end

  // Each read waits for the producer, about AHEAD lines at 0.889 per cycle
  wait_cycles(4 * AHEAD);
  run_end = cycle;
  fills   = bw_rd_total(BW_PART_RING) - fills_earlier;
  bw_stash_finish("bw_overwrite_held");
  foreach (reads[k]) begin
    if (!reads[k].done || reads[k].t_done > run_end) late++;
    else if (reads[k].t_done - reads[k].t_addr > worst) worst = reads[k].t_done - reads[k].t_addr;
  end
  $display("bw_overwrite_held: %0d reads ahead of the producer, %0d not complete within %0d cycles, worst %0d cycles",
           READS, late, 4 * AHEAD, worst);
  if (late != 0) begin
    tb_fail($sformatf("bw_overwrite_held: %0d of %0d held reads did not complete while the stash ran",
                      late, READS));
  end

  // The reads must have missed, or no fill was ever held
  $display("bw_overwrite_held: %0d fills of the ring partition in %0d cycles, RATE 1 refills %.1f lines",
           fills, 4 * AHEAD + 40 * READS,
           2.0 * real'(4 * AHEAD + 40 * READS) / real'(BW_REFILL_ONE));
  if (fills < READS / 2) begin
    tb_fail($sformatf("bw_overwrite_held: only %0d of %0d reads missed", fills, READS));
  end

  // Early lines are hits or fills sent on a full bucket, its refill and the
  // overshoot at each port
  foreach (reads[k]) begin
    lines[targets[k]] = 1'b1;
    if (reads[k].done && reads[k].t_done - pushed[k] < AHEAD / 2) early_lines[targets[k]] = 1'b1;
  end
  hits       = (fills < lines.num()) ? lines.num() - fills : 0;
  early_most = hits + MEM_PORTS * (1 + BW_OVERSHOOT_LINES +
                                   (run_end - phase_start + BW_REFILL_ONE - 1) / BW_REFILL_ONE);
  $display("bw_overwrite_held: %0d of %0d lines read within %0d cycles of the push, at most %0d",
           early_lines.num(), lines.num(), AHEAD / 2, early_most);
  if (early_lines.num() > early_most) begin
    tb_fail($sformatf("bw_overwrite_held: %0d lines read before the producer reached them, at most %0d",
                      early_lines.num(), early_most));
  end
  bw_hold_exempt[BW_PART_RING] = 1'b0;
  bw_stop_all("bw_overwrite_held");
  bw_check_counters("bw_overwrite_held");
endtask

// ----------------------------------------------------------------------------
// Commit of a hard-limited window with fills held
// ----------------------------------------------------------------------------

// A is hard at RATE 1 with its hosts' fills held. A commit that changes A's
// window lifts the holds while it is pending, so it completes promptly, and
// B's reads on the other hosts finish within 4,000 cycles throughout.
task automatic test_bw_commit_held();
  localparam longint LIMIT = 4000;
  longint start;
  longint took;
  real mean;
  longint worst;
  int count;
  longint worst_b = 0;

  bw_windows();
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  bw_set(BW_PART_A, BW_HARD, 1, 1);
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    bw_run[host] = 1'b1;
    fork
      if (host < 2) bw_stream(host, {BW_A_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 0, 4);
      else bw_stream(host, {BW_B_MB, 20'h0} + addr_t'(host) * 'h200_0000, 15, 512, 30, 2);
    join_none
  end

  for (int round = 0; round < 3; round++) begin
    wait_cycles(5000);
    dt_set_window(BW_WIN_A, win_ctrl(1'b1, 0, 1'(round % 2 == 0), BW_PART_A, 1'b0, 1'b0),
                  BW_A_MB, BW_A_MB + 20'(BW_A_MBS - 1), BW_A_XMB);
    start = cycle;
    bw_commit_busy = 1'b1;
    commit_windows(LIMIT);
    bw_commit_busy = 1'b0;
    took = cycle - start;
    $display("bw_commit_held: commit %0d with A's fills held took %0d cycles", round, took);
  end
  wait_cycles(2000);
  for (int h = 2; h < HOSTS; h++) begin
    bw_latency(h, 0, cycle, mean, worst, count);
    $display("bw_commit_held: host %0d B reads mean latency %.1f worst %0d over %0d reads", h, mean,
             worst, count);
    if (worst > worst_b) worst_b = worst;
    if (count == 0) tb_fail($sformatf("bw_commit_held: no B read completed on host %0d", h));
  end
  if (worst_b > LIMIT) tb_fail($sformatf("bw_commit_held: a B read took %0d cycles", worst_b));
  bw_stop_all("bw_commit_held");
  bw_check_counters("bw_commit_held");
endtask

// ----------------------------------------------------------------------------
// Uncached writes of narrow beats
// ----------------------------------------------------------------------------

// Every 64-byte piece of an uncached write is charged one line whatever its
// beats, so MEM_WR_LINES of A counts the pieces. A is hard at a low rate, and
// no write waits on it. Hosts 0 and 2 read A's uncached window meanwhile, and
// their pieces must keep to the read bucket.
task automatic test_bw_unc_narrow();
  localparam longint LIMIT = 4000;
  hly_axi_txn writes[$];
  longint read_start;
  longint read_earlier[MEM_PORTS];
  longint pieces = 0;
  longint seen;
  longint worst = 0;
  int lines_touched;
  addr_t page;
  addr_t addr;
  int size;
  int len;
  int beats_per_line;

  bw_windows();
  bw_set(BW_PART_A, BW_HARD, 41, 16);
  for (int m = 0; m < MEM_PORTS; m++) read_earlier[m] = bw_rd_lines[m][BW_PART_A];
  read_start = cycle;
  for (int h = 0; h < HOSTS; h += 2) begin
    automatic int host = h;
    bw_host_outstanding(host, 16, 16);
    bw_run[host] = 1'b1;
    fork
      bw_stream(host, {BW_A_UNC_MB, 20'h0} + 'h10_0000 + addr_t'(host) * 'h20_0000, 15, 512, 0, 4);
    join_none
  end
  for (int k = 0; k < 400; k++) begin
    hly_axi_txn txn;
    int h;
    h    = 1 + 2 * (k % 2);
    size = pick(0, 4);
    len  = pick(0, 15);
    page = {BW_A_UNC_MB, 20'h0} + addr_t'(4096 * pick(0, 255));
    addr = page + addr_t'((1 << size) * pick(0, 4096 / (1 << size) - (len + 1)));
    txn  = make_burst(1'b1, addr, 8'(len), 3'(size), BURST_INCR, 6'(pick(0, 15)));
    lines_touched = int'((((addr + addr_t'((len + 1) << size) - 1) >> 6) - (addr >> 6)) + 1);
    pieces += lines_touched;
    host_push(h, txn);
    writes.push_back(txn);
    if (k % 8 == 7) wait_cycles(pick(0, 40));
  end
  foreach (writes[k]) dt_wait_done(writes[k], 100_000, "bw_unc_narrow write");
  for (int m = 0; m < MEM_PORTS; m++) begin
    bw_ceiling_check("bw_unc_narrow uncached reads", m, bw_rd_lines[m][BW_PART_A] - read_earlier[m],
                     cycle - read_start, 41, 16);
  end
  foreach (writes[k]) begin
    if (writes[k].t_done - writes[k].t_addr > worst) worst = writes[k].t_done - writes[k].t_addr;
  end
  bw_stop_all("bw_unc_narrow");
  bw_wait_memory_idle(50_000, "bw_unc_narrow");
  seen = bw_wr_lines[0][BW_PART_A] + bw_wr_lines[1][BW_PART_A];
  $display("bw_unc_narrow: %0d narrow uncached writes in %0d pieces, %0d AW of partition %0d seen, worst write %0d cycles",
           writes.size(), pieces, seen, BW_PART_A, worst);
  if (seen != pieces) tb_fail($sformatf("bw_unc_narrow: %0d pieces expected, %0d seen", pieces, seen));
  if (worst > LIMIT) tb_fail($sformatf("bw_unc_narrow: a write took %0d cycles", worst));
  bw_check_counters("bw_unc_narrow");
endtask

initial begin
  if (test_selected("bw_ring_writeback")) begin
    wait_ready();
    test_bw_ring_writeback();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_overwrite_held")) begin
    wait_ready();
    test_bw_overwrite_held();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_commit_held")) begin
    wait_ready();
    test_bw_commit_held();
    finish_test();
  end
end

initial begin
  if (test_selected("bw_unc_narrow")) begin
    wait_ready();
    test_bw_unc_narrow();
    finish_test();
  end
end
