// ============================================================================
// bw_mshr_stash.svh : stash writes beside held fills at one slice
// ============================================================================

// Cycles of the stash run, once A holds fills at the aimed slice
localparam longint BW_STASH_RUN = 24_000;

// Cycles in which the aimed slice or slice 1 leaves a stash request waiting
// at its input, and the host reads inside the aimed slice, from its input to
// its answer. The hosts of this test read that slice alone and write nothing,
// so beyond its six input and lookup places every such read holds an MSHR.
// Slice 1 exists in every build.
longint bw_stash_wait_aimed = 0;
longint bw_stash_wait_beside = 0;
longint bw_aimed_reads = 0;
longint bw_aimed_reads_most = 0;
longint bw_wait_reads_sum = 0;
longint bw_wait_reads_fewest = -1;

always @(posedge clk) begin
`ifndef HLY_TB_NETLIST
  if (rst_n) begin
    if (u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_host_valid &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_host_ready &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_host_req.op == OP_READ) begin
      bw_aimed_reads++;
    end
    if (u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_rsp_valid &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_rsp_ready &&
        u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_rsp.src != SRC_W'(SRC_STASH)) begin
      bw_aimed_reads--;
    end
  end
  if (rst_n && bw_stash_run) begin
    if (bw_aimed_reads > bw_aimed_reads_most) bw_aimed_reads_most = bw_aimed_reads;
    if (u_dut.g_slice[BW_COLUMN_SLICE].u_slice.i_stash_valid &&
        !u_dut.g_slice[BW_COLUMN_SLICE].u_slice.o_stash_ready) begin
      bw_stash_wait_aimed++;
      bw_wait_reads_sum += bw_aimed_reads;
      if (bw_wait_reads_fewest < 0 || bw_aimed_reads < bw_wait_reads_fewest) begin
        bw_wait_reads_fewest = bw_aimed_reads;
      end
    end
    if (u_dut.g_slice[1].u_slice.i_stash_valid && !u_dut.g_slice[1].u_slice.o_stash_ready) begin
      bw_stash_wait_beside++;
    end
  end
`endif
end

// Partition A is hard at RATE 41 and misses from hosts 0 and 1 at a 512-byte
// stride into one slice, so its fills are held up to the MSHR cap there.
// Partition B, with MODE off, misses into the same slice from hosts 2 and 3.
// The stash runs 4 KiB bursts at the target-1 rate into a ring over every
// slice. A stash write is a full-line write, which reserves no MSHR, and the
// slice issues from a window of four requests per class, so neither the held
// fills nor B's misses may backpressure the stash port.
task automatic test_bw_mshr_stash();
  string what = "bw_mshr_stash";
  longint at_cap_earlier;
  longint a_earlier;
  longint a_lines;
  longint b_beats;
  longint start;
  int open_reads;

  bw_windows();
  bw_stash_setup(0, BW_RING_MBS);
  for (int h = 0; h < HOSTS; h++) bw_host_outstanding(h, 16, 16);
  bw_set(BW_PART_A, BW_HARD, 41, 16);
  bw_arm_window(BW_PART_A, BW_STASH_RUN);

  // A on hosts 0 and 1, B on hosts 2 and 3, all aimed at one slice
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    automatic logic [19:0] first_mb = (h < 2) ? BW_A_MB : BW_B_MB;
    bw_run[host] = 1'b1;
    fork
      bw_column(host, {first_mb, 20'h0} + addr_t'(host) * 'h200_0000, BW_COLUMN_SLICE, 4);
    join_none
  end

  // A at its cap before the stash starts
  start = cycle;
  while (bw_at_cap_cycles == 0 && cycle - start < 20_000) @(posedge clk);
  if (bw_at_cap_cycles != 0) begin
    $display("%s: A at the MSHR cap of slice %0d from cycle %0d", what, BW_COLUMN_SLICE, cycle);
  end
  wait_cycles(BW_SETTLE);

  // Stash run
  at_cap_earlier = bw_at_cap_cycles;
  a_earlier = bw_rd_total(BW_PART_A);
  bw_stash_start();
  bw_measure(4'b1100, BW_STASH_RUN, b_beats);
  a_lines = bw_rd_total(BW_PART_A) - a_earlier;
  open_reads = 0;
  for (int h = 0; h < HOSTS; h++) open_reads += bw_host_pending(h);
  $display("%s: over %0d cycles A sent %0d lines (RATE x cycles %.1f) and was at the cap in %0d cycles, B read %.3f lines per cycle, %0d reads open at the end",
           what, BW_STASH_RUN, a_lines, 41.0 * real'(BW_STASH_RUN) / real'(BW_REFILL_ONE),
           bw_at_cap_cycles - at_cap_earlier, real'(b_beats) / 2.0 / real'(BW_STASH_RUN),
           open_reads);
  $display("%s: a stash request waited at slice %0d in %0d cycles and at slice 1 in %0d", what,
           BW_COLUMN_SLICE, bw_stash_wait_aimed, bw_stash_wait_beside);
  $display("%s: host reads inside slice %0d: at most %0d, %.1f on average and at least %0d while a stash request waited",
           what, BW_COLUMN_SLICE, bw_aimed_reads_most,
           real'(bw_wait_reads_sum) / real'(bw_stash_wait_aimed > 0 ? bw_stash_wait_aimed : 1),
           bw_wait_reads_fewest);

  // A held at the cap, B moving
  if (bw_empty_at[0][BW_PART_A] < 0) tb_fail({what, ": A never used up its read bucket at port 0"});
  if (bw_at_cap_cycles == at_cap_earlier) tb_fail({what, ": A never reached the MSHR cap"});
  if (b_beats == 0) tb_fail({what, ": no read of B completed during the stash run"});

  // Stash records, then every read complete
  for (int h = 0; h < HOSTS; h++) bw_run[h] = 1'b0;
  bw_stash_finish(what);
  bw_stop_all(what);
  for (int h = 0; h < HOSTS; h++) begin
    int done = 0;
    foreach (bw_txns[h][i]) done += int'(bw_txns[h][i].done);
    $display("%s: host %0d completed %0d of %0d reads of partition %s", what, h, done,
             bw_txns[h].size(), h < 2 ? "A" : "B");
    if (done != bw_txns[h].size() || done == 0) begin
      tb_fail($sformatf("%s: host %0d completed %0d of %0d reads", what, h, done,
                        bw_txns[h].size()));
    end
  end
  bw_check_counters(what);
endtask

initial begin
  if (test_selected("bw_mshr_stash")) begin
    wait_ready();
    test_bw_mshr_stash();
    finish_test();
  end
end
