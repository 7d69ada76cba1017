// ============================================================================
// tb_events_check.sv : one event counter block against a counting model
// ============================================================================

module tb_events_check #(
    parameter int unsigned SLICES = 8,
    parameter int unsigned LOW_W  = 32,
    parameter int unsigned OCC_W  = 32,
    parameter int unsigned CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  import hly_pkg::*;
  import hly_regs_pkg::*;

  // Slice events reach the counters three edges after they are presented,
  // memory line charges two
  localparam int unsigned LATENCY = 3;
  localparam int unsigned MEM_LATENCY = 2;

  // A reset of one edge, late in the run and with traffic going on
  localparam int unsigned SHORT_RESET_CYCLE = CYCLES - 500;

  hly_slice_evt_t  [   SLICES-1:0]                 evt;
  hly_bw_evt_t     [MEM_PORTS-1:0]                 bw_evt;
  logic                                            snapshot;
  hly_part_count_t [    PARTS-1:0]                 counts;
  hly_mem_count_t  [    PARTS-1:0][MEM_PORTS-1:0] mem_counts;
  logic            [    RINGS-1:0]                 cap_miss;
  logic            [    RINGS-1:0][CAP_MISSED_W-1:0] cap_missed;
  logic            [    RINGS-1:0][CAP_MISSED_W-1:0] missed_preset;
  logic                                            short_reset;

  longint                       rd_lines      [  PARTS] [MEM_PORTS];
  longint                       wr_lines      [  PARTS] [MEM_PORTS];
  longint                       rd_hist       [MEM_LATENCY] [PARTS] [MEM_PORTS];
  longint                       wr_hist       [MEM_LATENCY] [PARTS] [MEM_PORTS];
  longint                       expect_rd     [  PARTS] [MEM_PORTS];
  longint                       expect_wr     [  PARTS] [MEM_PORTS];

  longint                       occ           [  PARTS];
  longint                       hits          [  PARTS];
  longint                       misses        [  PARTS];
  longint                       occ_hist      [LATENCY] [PARTS];
  longint                       hit_hist      [LATENCY] [PARTS];
  longint                       miss_hist     [LATENCY] [PARTS];
  longint                       expect_occ    [  PARTS];
  longint                       expect_hit    [  PARTS];
  longint                       expect_miss   [  PARTS];
  logic                         expect_valid;
  int unsigned                  snapshots;
  int unsigned                  negative_seen;

  // Missed triggers, counted the edge after each pulse and held at the top
  longint                       missed        [  RINGS];
  int unsigned                  top_pulses;

  hly_events #(
      .SLICES(SLICES),
      .LOW_W (LOW_W),
      .OCC_W (OCC_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n && !short_reset),
      .i_evt       (evt),
      .i_bw_evt    (bw_evt),
      .i_snapshot  (snapshot),
      .o_part_count(counts),
      .o_mem_count (mem_counts),
      .i_cap_miss  (cap_miss),
      .o_cap_missed(cap_missed)
  );

  // Occupancy is kept in OCC_W bits and read sign-extended
  function automatic longint occ_view(longint value);
    longint shifted;
    shifted = value <<< (64 - OCC_W);
    return shifted >>> (64 - OCC_W);
  endfunction

  task automatic random_events(int busy_pct);
    for (int s = 0; s < SLICES; s++) begin
      evt[s] = '0;
      if ($urandom_range(99) < busy_pct) begin
        evt[s].part = part_t'($urandom);
        case ($urandom_range(
            2
        ))
          0:       evt[s].hit = 1'b1;
          1:       evt[s].miss = 1'b1;
          default: ;
        endcase
        evt[s].fill       = ($urandom_range(3) == 0);
        evt[s].fill_part  = part_t'($urandom);
        evt[s].evict      = ($urandom_range(3) == 0);
        evt[s].evict_part = part_t'($urandom);
        evt[s].consume    = ($urandom_range(15) == 0);
        evt[s].inval      = ($urandom_range(15) == 0);
        if ($urandom_range(7) == 0) begin
          for (int p = 0; p < PARTS; p++) evt[s].lost[p] = lost_count_t'($urandom_range(WAYS));
        end
      end
    end

    // Now and then every slice takes the most lines a cycle can take off one
    // partition, which is the widest delta the counter must hold
    if ($urandom_range(63) == 0) begin
      part_t target = part_t'($urandom);
      for (int s = 0; s < SLICES; s++) begin
        evt[s]              = '0;
        evt[s].part         = target;
        evt[s].miss         = 1'b1;
        evt[s].evict        = 1'b1;
        evt[s].evict_part   = target;
        evt[s].inval        = 1'b1;
        evt[s].lost[target] = lost_count_t'(WAYS);
      end
    end
  endtask

  // Charges of up to two write lines a cycle, and now and then every bit set
  task automatic random_charges(int busy_pct);
    for (int m = 0; m < MEM_PORTS; m++) begin
      bw_evt[m] = '0;
      for (int p = 0; p < PARTS; p++) begin
        if ($urandom_range(99) < busy_pct) begin
          bw_evt[m].rd[p] = 1'($urandom);
          bw_evt[m].wr[p] = BW_WR_CHARGE_W'($urandom_range(2));
        end
      end
      if ($urandom_range(63) == 0) begin
        bw_evt[m].rd = '1;
        for (int p = 0; p < PARTS; p++) bw_evt[m].wr[p] = BW_WR_CHARGE_W'(2);
      end
    end
  endtask

  // Model of one cycle, written from the event rules
  task automatic count_events();
    for (int m = 0; m < MEM_PORTS; m++) begin
      for (int p = 0; p < PARTS; p++) begin
        rd_lines[p][m] += longint'(bw_evt[m].rd[p]);
        wr_lines[p][m] += longint'(bw_evt[m].wr[p]);
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      if (evt[s].hit) hits[evt[s].part]++;
      if (evt[s].miss) misses[evt[s].part]++;
      if (evt[s].fill) occ[evt[s].fill_part]++;
      if (evt[s].evict) occ[evt[s].evict_part]--;
      if (evt[s].consume) occ[evt[s].part]--;
      if (evt[s].inval) occ[evt[s].part]--;
      for (int p = 0; p < PARTS; p++) occ[p] -= evt[s].lost[p];
    end
  endtask

  // Model after a reset edge: the counts, the events of the edge's own cycle
  // and those still in the input stages are gone, and the snapshot reads zero
  task automatic clear_model();
    for (int r = 0; r < RINGS; r++) begin
      missed[r] = 0;
    end
    for (int p = 0; p < PARTS; p++) begin
      occ[p]         = 0;
      hits[p]        = 0;
      misses[p]      = 0;
      expect_occ[p]  = 0;
      expect_hit[p]  = 0;
      expect_miss[p] = 0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        occ_hist[stage][p]  = 0;
        hit_hist[stage][p]  = 0;
        miss_hist[stage][p] = 0;
      end
      for (int m = 0; m < MEM_PORTS; m++) begin
        rd_lines[p][m]  = 0;
        wr_lines[p][m]  = 0;
        expect_rd[p][m] = 0;
        expect_wr[p][m] = 0;
        for (int stage = 0; stage < MEM_LATENCY; stage++) begin
          rd_hist[stage][p][m] = 0;
          wr_hist[stage][p][m] = 0;
        end
      end
    end
    expect_valid = 1'b1;
  endtask

  initial begin
    int busy_pct;
    o_done        = 1'b0;
    o_errors      = 0;
    evt           = '0;
    bw_evt        = '0;
    snapshot      = 1'b0;
    expect_valid  = 1'b0;
    snapshots     = 0;
    negative_seen = 0;
    busy_pct      = 50;
    cap_miss      = '0;
    short_reset   = 1'b0;
    top_pulses    = 0;
    for (int r = 0; r < RINGS; r++) begin
      missed[r] = 0;
    end
    for (int p = 0; p < PARTS; p++) begin
      occ[p]    = 0;
      hits[p]   = 0;
      misses[p] = 0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        occ_hist[stage][p]  = 0;
        hit_hist[stage][p]  = 0;
        miss_hist[stage][p] = 0;
      end
      for (int m = 0; m < MEM_PORTS; m++) begin
        rd_lines[p][m] = 0;
        wr_lines[p][m] = 0;
        for (int stage = 0; stage < MEM_LATENCY; stage++) begin
          rd_hist[stage][p][m] = 0;
          wr_hist[stage][p][m] = 0;
        end
      end
    end
    @(posedge i_clk iff i_rst_n);
    #1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        busy_pct = $urandom_range(0, 100);
      end
      random_events(busy_pct);
      random_charges(busy_pct);
      snapshot = ($urandom_range(31) == 0);
      for (int r = 0; r < RINGS; r++) begin
        cap_miss[r] = ($urandom_range(99) < busy_pct / 4);
        if (cap_miss[r]) begin
          top_pulses += int'(missed[r] == longint'(32'hFFFF_FFFF));
          missed[r] = (missed[r] < longint'(32'hFFFF_FFFF)) ? missed[r] + 1 : missed[r];
        end
      end

      // Halfway through, every counter is preset a few counts below its top
      if (cycle == CYCLES / 2) begin
        cap_miss = '0;
        for (int r = 0; r < RINGS; r++) begin
          missed_preset[r] = 32'hFFFF_FFFF - 32'($urandom_range(40));
          missed[r] = longint'(missed_preset[r]);
        end
        $assertoff(0, u_dut.g_ring);
        force u_dut.missed_r = missed_preset;
      end

      if (cycle == SHORT_RESET_CYCLE) begin
        short_reset = 1'b1;
      end

      // A snapshot taken now holds the totals from LATENCY cycles back
      if (snapshot) begin
        for (int p = 0; p < PARTS; p++) begin
          expect_occ[p]  = occ_hist[LATENCY-1][p];
          expect_hit[p]  = hit_hist[LATENCY-1][p];
          expect_miss[p] = miss_hist[LATENCY-1][p];
          for (int m = 0; m < MEM_PORTS; m++) begin
            expect_rd[p][m] = rd_hist[MEM_LATENCY-1][p][m];
            expect_wr[p][m] = wr_hist[MEM_LATENCY-1][p][m];
          end
        end
      end
      count_events();
      @(posedge i_clk);
      for (int stage = LATENCY - 1; stage > 0; stage--) begin
        occ_hist[stage]  = occ_hist[stage-1];
        hit_hist[stage]  = hit_hist[stage-1];
        miss_hist[stage] = miss_hist[stage-1];
      end
      occ_hist[0]  = occ;
      hit_hist[0]  = hits;
      miss_hist[0] = misses;
      for (int stage = MEM_LATENCY - 1; stage > 0; stage--) begin
        rd_hist[stage] = rd_hist[stage-1];
        wr_hist[stage] = wr_hist[stage-1];
      end
      rd_hist[0] = rd_lines;
      wr_hist[0] = wr_lines;
      if (snapshot) begin
        expect_valid = 1'b1;
        snapshots++;
      end
      if (short_reset) begin
        clear_model();
      end
      #1;
      short_reset = 1'b0;
      if (cycle == CYCLES / 2) begin
        release u_dut.missed_r;
      end
      if (cycle == CYCLES / 2 + 1) begin
        $asserton(0, u_dut.g_ring);
      end

      for (int r = 0; r < RINGS; r++) begin
        if (cap_missed[r] !== CAP_MISSED_W'(missed[r])) begin
          $error("events S%0d L%0d: ring %0d missed %h, expected %h", SLICES, LOW_W, r,
                 cap_missed[r], CAP_MISSED_W'(missed[r]));
          o_errors++;
        end
      end

      // Snapshot registers hold between snapshots
      if (expect_valid) begin
        for (int p = 0; p < PARTS; p++) begin
          if (counts[p].occ !== occ_view(
                  expect_occ[p]
              ) || counts[p].hit !== expect_hit[p] || counts[p].miss !== expect_miss[p]) begin
            $error("events S%0d L%0d: partition %0d reads %0d/%0d/%0d, expected %0d/%0d/%0d",
                   SLICES, LOW_W, p, $signed(counts[p].occ), counts[p].hit, counts[p].miss,
                   occ_view(expect_occ[p]), expect_hit[p], expect_miss[p]);
            o_errors++;
          end
          if ($signed(counts[p].occ) < 0) begin
            negative_seen++;
          end
          for (int m = 0; m < MEM_PORTS; m++) begin
            if (mem_counts[p][m].rd !== expect_rd[p][m] || mem_counts[p][m].wr !== expect_wr[p][m]) begin
              $error("events S%0d L%0d: partition %0d port %0d reads %0d/%0d lines, expected %0d/%0d",
                     SLICES, LOW_W, p, m, mem_counts[p][m].rd, mem_counts[p][m].wr,
                     expect_rd[p][m], expect_wr[p][m]);
              o_errors++;
            end
          end
        end
      end
    end
    if (top_pulses < RINGS) begin
      $error("events S%0d L%0d: %0d pulses at the top of the missed counters", SLICES, LOW_W,
             top_pulses);
      o_errors++;
    end
    if (snapshots < CYCLES / 64 || negative_seen == 0) begin
      $error("events S%0d L%0d: %0d snapshots, %0d negative occupancy reads", SLICES, LOW_W,
             snapshots, negative_seen);
      o_errors++;
    end
    $display("events S%0d L%0d O%0d: %0d snapshots, hits of partition 0 %0d, write lines of partition 0 at port 1 %0d",
             SLICES, LOW_W, OCC_W, snapshots, hits[0], wr_lines[0][1]);
    o_done = 1'b1;
  end

endmodule
