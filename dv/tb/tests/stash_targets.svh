// ============================================================================
// stash_targets.svh : target-3 fault mix and target-1 stash rate
// ============================================================================

// ----------------------------------------------------------------------------
// Single-bit SRAM errors
// ----------------------------------------------------------------------------

// Codewords already flipped, so that no word takes a second error
bit st_flipped[longint];

task automatic st_flip_random();
  int slice;
  int set;
  int way;
  int word;
  int bit_index;
  longint key;
  slice = pick(0, SLICES - 1);
  set   = pick(0, SETS - 1);
  way   = pick(0, 15);
  word  = pick(0, 7);
  key   = ((longint'(slice) * SETS + set) * 16 + way) * 8 + word;
  if (st_flipped.exists(key)) return;
  st_flipped[key] = 1'b1;
  bit_index = (pick(0, 8) == 0) ? 512 + 8 * word + pick(0, 7) : 64 * word + pick(0, 63);
  slice_flip(HOOK_DATA, slice, set, way, bit_index);
endtask

// ----------------------------------------------------------------------------
// Host traffic with its latency
// ----------------------------------------------------------------------------

task automatic st_host_traffic(int h, int count, addr_t lo, addr_t hi, int reads_only, int gap);
  hly_axi_txn txn;
  for (int i = 0; i < count; i++) begin
    while (host_queued(h) >= 4) @(posedge clk);
    if (reads_only) begin
      txn = make_burst(
          1'b0,
          lo + addr_t'(64 * pick(
              0, int'((hi - lo + 1) / 64) - 1
          )),
          8'd1,
          3'd5,
          BURST_INCR,
          6'(pick(
              0, 15))
      );
    end else begin
      txn = random_burst(pick(0, 1), lo, hi, FAULT_NONE);
    end
    host_push(h, txn);
    st_host_txns.push_back(txn);
    if (gap > 0) wait_cycles(gap);
  end
endtask

function automatic longint st_host_worst(output int done_count);
  longint worst = 0;
  done_count = 0;
  foreach (st_host_txns[i]) begin
    if (st_host_txns[i].done && st_host_txns[i].t_done > 0) begin
      done_count++;
      if (st_host_txns[i].t_done - st_host_txns[i].t_addr > worst) begin
        worst = st_host_txns[i].t_done - st_host_txns[i].t_addr;
      end
    end
  end
  return worst;
endfunction

// ----------------------------------------------------------------------------
// Target 3: fault mix with host traffic and SRAM errors
// ----------------------------------------------------------------------------

task automatic test_stash_target3();
  localparam int LIMIT = 4000;
  hly_stash_burst held[PORT_CHANNELS];
  hly_stash_burst burst;
  hly_stash_burst intact[$];
  logic [31:0] seq[PORT_CHANNELS];
  int bursts = 1500;
  int channel;
  int roll;
  int done_count;
  int lost_good = 0;
  longint worst;
  bit running;
  void'($value$plusargs("BURSTS=%d", bursts));

  st_setup(1'b0);
  st_ring(0, ST_RING0_MB, 1, 0, 8'b0000_1111);
  for (int c = 0; c < 4; c++) begin
    seq[c] = 32'(c) << 24;
    st_channel(c, seq[c], 1'b1);
  end
  hosts_backpressure(90, 90);
  running = 1'b1;
  fork
    // Stash bursts with the fault mix, 2% of each
    begin
      for (int i = 0; i < bursts; i++) begin
        channel = pick(0, 3);
        burst   = st_burst(channel, seq[channel], st_random_length());
        seq[channel]++;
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
          st_send(burst);
          burst = burst.copy();
          burst.fault = STASH_OK;
          burst.idle_before = 0;
          st_send(burst);
          continue;
        end else begin
          intact.push_back(burst);
        end
        st_send(burst);
        if (held[channel] != null) begin
          st_send(held[channel]);
          held[channel] = null;
        end
        while (u_stash.pending() > 8) @(posedge clk);
      end
      for (int c = 0; c < 4; c++) if (held[c] != null) st_send(held[c]);
      st_wait_sent(200_000, "target3 stash");
      running = 1'b0;
    end

    // Consumer of ring 0
    while (running) begin
      sp_consume(128, "target3 consumer");
      wait_cycles(500);
    end

    // SRAM errors
    while (running) begin
      st_flip_random();
      wait_cycles(pick(100, 400));
    end

    // Host traffic into the host window, partition 0
    while (running) st_host_traffic(1, 20, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    while (running) st_host_traffic(2, 20, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
    while (running) st_host_traffic(3, 20, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hFFFF, 0, 0);
  join
  hosts_wait_idle(50_000);
  st_wait_quiet(100_000, "target3");
  sp_consume(128, "target3 consumer");

  // Every record against the model, and no intact burst lost
  st_check_records(0, hly_model_stash_count() - 1, "target3");
  st_check_regs("target3");
  foreach (intact[i]) begin
    if (intact[i].index < 0) begin
      lost_good++;
    end else if (!hly_model_stash_field(intact[i].index, FIELD_STORED)) begin
      lost_good++;
      if (lost_good <= 5) begin
        tb_fail($sformatf(
                "target3: intact %s not stored (class %0d reason %0d)",
                intact[i].describe(),
                hly_model_stash_field(
                    intact[i].index, FIELD_CLASS
                ),
                hly_model_stash_field(
                    intact[i].index, FIELD_REASON
                )
                ));
      end
    end
  end
  if (lost_good != 0) tb_fail($sformatf("target3: %0d intact bursts not stored", lost_good));
  worst = st_host_worst(done_count);
  $display("target3: %s", st_summary(0, hly_model_stash_count() - 1));
  $display("target3: %0d SRAM bit errors injected, %0d host transactions", st_flipped.num(),
           done_count);
  $display("target3_host_worst_latency_cycles=%0d", worst);
  if (worst > LIMIT)
    tb_fail($sformatf("target3: host transaction took %0d cycles, limit %0d", worst, LIMIT));
  if (done_count == 0) tb_fail("target3: no host transaction completed");
endtask

// ----------------------------------------------------------------------------
// Target 1: 4 KiB bursts at 25.6 GB/s with host reads at 40%
// ----------------------------------------------------------------------------

localparam logic [19:0] T1_RING_MB = 20'h040;
localparam int T1_RING_MBS = 16;
localparam int T1_WIN_RING = 4;

task automatic test_stash_target1();
  longint cycles = 200_000;
  longint stalls;
  longint first_stall;
  longint start;
  longint first;
  longint last;
  longint beats;
  int done_count;
  int bursts = 0;
  longint worst;
  bit running;
  void'($value$plusargs("CYCLES=%d", cycles));

  st_setup(1'b0);
  dt_set_window(T1_WIN_RING, st_ring_win_ctrl(2, 1'b0, ST_RING_PART), T1_RING_MB,
                T1_RING_MB + T1_RING_MBS - 1, T1_RING_MB + ST_REMAP_OFFSET);
  commit_windows(10_000);
  st_ring(2, T1_RING_MB, T1_RING_MBS, 0, 8'b0000_0001);
  st_channel(0, 0, 1'b1);

  // 0.889 beats per cycle is 25.6 GB/s at 450 MHz
  u_stash.set_pace(889);
  u_stash.count_stalls(1'b1);
  start   = cycle;
  running = 1'b1;
  fork
    begin
      while (cycle - start < cycles) begin
        while (u_stash.pending() < 4) begin
          st_send(st_burst(0, 32'(bursts), 4096));
          bursts++;
        end
        @(posedge clk);
      end
      running = 1'b0;
    end
    // A 64-byte read is two beats, so one every five cycles is 40%
    for (int h = 0; h < HOSTS; h++) begin
      automatic int host = h;
      fork
        while (running) begin
          st_host_traffic(host, 1, {ST_HOST_MB, 20'h0}, {ST_HOST_MB, 20'h0} + 'hF_FFFF, 1, 5);
        end
      join_none
    end
  join_any
  while (running) @(posedge clk);
  st_wait_sent(50_000, "target1");
  hosts_wait_idle(50_000);
  wait_cycles(200);

  // Stopping the count clears it, so it is read first
  stalls      = u_stash.stall_cycles;
  first_stall = u_stash.stall_first;
  u_stash.count_stalls(1'b0);
  st_wait_quiet(100_000, "target1");

  first = -1;
  last  = -1;
  beats = 0;
  foreach (u_stash.sent[i]) begin
    if (u_stash.sent[i].t_first >= start && first < 0) first = u_stash.sent[i].t_first;
    if (u_stash.sent[i].t_first >= start) begin
      last = u_stash.sent[i].t_last;
      beats += u_stash.sent[i].data.size();
    end
  end
  worst = st_host_worst(done_count);
  $display("target1: %0d bursts, %0d beats in %0d cycles, %.2f GB/s at 450 MHz", bursts, beats,
           last - first + 1, real'(beats) * 64.0 * 0.45 / real'(last - first + 1));
  $display("target1: %0d host reads, worst latency %0d cycles", done_count, worst);
  $display("target1_tready_low_cycles=%0d", stalls);
  if (stalls != 0) begin
    tb_fail($sformatf("target1: TREADY low in %0d cycles with a beat waiting, first at %0d", stalls,
                      first_stall));
  end
  if (real'(beats) / real'(last - first + 1) < 0.88) tb_fail("target1: rate below 25.6 GB/s");
  rc_check_records(0, hly_model_stash_count() - 1, "target1");
  if (rc_records_checked != hly_model_stash_count() || bursts == 0)
    tb_fail($sformatf("target1: %0d of %0d records compared", rc_records_checked,
                      hly_model_stash_count()));
  st_check_ring(2, int'(hly_model_stash_ring(2, RING_FILL)) - 256, 256, "target1");
  st_check_regs("target1");
endtask

initial begin
  if (test_selected("stash_target3")) begin
    wait_ready();
    test_stash_target3();
    st_finish_report();
    finish_test();
  end
end

initial begin
  if (test_selected("stash_target1")) begin
    wait_ready();
    test_stash_target1();
    st_finish_report();
    finish_test();
  end
end
