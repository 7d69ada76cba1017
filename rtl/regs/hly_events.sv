// ============================================================================
// hly_events.sv : partition, memory line and missed-trigger counters
// ============================================================================

module hly_events
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned SLICES = FULL_SLICES,
    parameter int unsigned LOW_W  = 32,
    parameter int unsigned OCC_W  = 32
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  hly_slice_evt_t  [   SLICES-1:0]                 i_evt,
    input  hly_bw_evt_t     [MEM_PORTS-1:0]                 i_bw_evt,
    input  logic                                            i_snapshot,
    output hly_part_count_t [    PARTS-1:0]                 o_part_count,
    output hly_mem_count_t  [    PARTS-1:0][MEM_PORTS-1:0] o_mem_count,

    // Missed triggers
    input  logic [RINGS-1:0]                   i_cap_miss,
    output logic [RINGS-1:0][CAP_MISSED_W-1:0] o_cap_missed
);

  localparam int unsigned HIGH_W = COUNT_W - LOW_W;
  localparam int unsigned NUM_W = $clog2(SLICES + 1);
  localparam int unsigned DELTA_W = $clog2(SLICES * (WAYS + 2) + 1) + 1;
  localparam int unsigned OCC_LOW_W = (OCC_W / 2 > DELTA_W) ? OCC_W / 2 : DELTA_W;
  localparam int unsigned OCC_HIGH_W = OCC_W - OCC_LOW_W;

  typedef logic [NUM_W-1:0] num_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;
  typedef logic signed [OCC_W-1:0] occ_t;
  typedef logic [OCC_LOW_W-1:0] occ_low_t;
  typedef logic [OCC_HIGH_W-1:0] occ_high_t;
  typedef logic signed [1:0] occ_adj_t;

  // Input stage
  hly_slice_evt_t  [SLICES-1:0] evt_r;

  // Per-partition counts of one cycle
  num_t            [ PARTS-1:0] hits_r;
  num_t            [ PARTS-1:0] misses_r;
  delta_t          [ PARTS-1:0] occ_delta_r;
  num_t            [ PARTS-1:0] hits;
  num_t            [ PARTS-1:0] misses;
  delta_t          [ PARTS-1:0] occ_delta;

  // Each counter's low part carries into its high part a cycle later.
  low_t            [ PARTS-1:0] hit_low_r;
  high_t           [ PARTS-1:0] hit_high_r;
  logic            [ PARTS-1:0] hit_carry_r;
  low_t            [ PARTS-1:0] miss_low_r;
  high_t           [ PARTS-1:0] miss_high_r;
  logic            [ PARTS-1:0] miss_carry_r;
  occ_low_t        [ PARTS-1:0] occ_low_r;
  occ_high_t       [ PARTS-1:0] occ_high_r;
  occ_adj_t        [ PARTS-1:0] occ_adj_r;
  occ_low_t        [ PARTS-1:0] occ_low_nxt;
  occ_adj_t        [ PARTS-1:0] occ_adj_nxt;
  logic            [ PARTS-1:0] occ_carry;
  occ_t            [ PARTS-1:0] occ;

  hly_part_count_t [ PARTS-1:0] snap_r;

  // Memory lines by partition and port
  hly_bw_evt_t     [MEM_PORTS-1:0]                 bw_evt_r;
  low_t            [    PARTS-1:0][MEM_PORTS-1:0] rd_low_r;
  high_t           [    PARTS-1:0][MEM_PORTS-1:0] rd_high_r;
  logic            [    PARTS-1:0][MEM_PORTS-1:0] rd_carry_r;
  low_t            [    PARTS-1:0][MEM_PORTS-1:0] wr_low_r;
  high_t           [    PARTS-1:0][MEM_PORTS-1:0] wr_high_r;
  logic            [    PARTS-1:0][MEM_PORTS-1:0] wr_carry_r;
  hly_mem_count_t  [    PARTS-1:0][MEM_PORTS-1:0] mem_snap_r;

  // Missed triggers, read directly without the snapshot
  logic            [    RINGS-1:0][CAP_MISSED_W-1:0] missed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_r    <= '0;
      bw_evt_r <= '0;
    end else begin
      evt_r    <= i_evt;
      bw_evt_r <= i_bw_evt;
    end
  end

  // ==========================================================================
  // Per-partition sums
  // ==========================================================================

  // A fill adds a line to its partition, an eviction takes one from the
  // victim's partition, a consume or invalidate takes one from the event's
  // partition, and lines lost to tag errors leave their own partitions
  always_comb begin
    for (int unsigned p = 0; p < PARTS; p++) begin
      hits[p]      = '0;
      misses[p]    = '0;
      occ_delta[p] = '0;
      for (int unsigned s = 0; s < SLICES; s++) begin
        if (evt_r[s].part == part_t'(p)) begin
          hits[p]      = hits[p] + num_t'(evt_r[s].hit);
          misses[p]    = misses[p] + num_t'(evt_r[s].miss);
          occ_delta[p] = occ_delta[p] - delta_t'(evt_r[s].consume) - delta_t'(evt_r[s].inval);
        end
        if (evt_r[s].fill && evt_r[s].fill_part == part_t'(p)) begin
          occ_delta[p] = occ_delta[p] + delta_t'(1);
        end
        if (evt_r[s].evict && evt_r[s].evict_part == part_t'(p)) begin
          occ_delta[p] = occ_delta[p] - delta_t'(1);
        end
        occ_delta[p] = occ_delta[p] - delta_t'(evt_r[s].lost[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r      <= '0;
      misses_r    <= '0;
      occ_delta_r <= '0;
    end else begin
      hits_r      <= hits;
      misses_r    <= misses;
      occ_delta_r <= occ_delta;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // The occupancy low half takes the signed delta, and the high half takes
  // the carry less the delta's sign a cycle later (-1, 0 or +1)
  always_comb begin
    for (int unsigned p = 0; p < PARTS; p++) begin
      {occ_carry[p], occ_low_nxt[p]} = {1'b0, occ_low_r[p]} + {1'b0, OCC_LOW_W'(occ_delta_r[p])};
      occ_adj_nxt[p] = occ_adj_t'({1'b0, occ_carry[p]}) - occ_adj_t'({1'b0, occ_delta_r[p][DELTA_W-1]});
      occ[p] = {occ_high_r[p] + OCC_HIGH_W'(occ_adj_r[p]), occ_low_r[p]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_low_r    <= '0;
      hit_high_r   <= '0;
      hit_carry_r  <= '0;
      miss_low_r   <= '0;
      miss_high_r  <= '0;
      miss_carry_r <= '0;
      occ_low_r    <= '0;
      occ_high_r   <= '0;
      occ_adj_r    <= '0;
    end else begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        {hit_carry_r[p], hit_low_r[p]}   <= {1'b0, hit_low_r[p]} + (LOW_W + 1)'(hits_r[p]);
        {miss_carry_r[p], miss_low_r[p]} <= {1'b0, miss_low_r[p]} + (LOW_W + 1)'(misses_r[p]);
        hit_high_r[p]                    <= hit_high_r[p] + high_t'(hit_carry_r[p]);
        miss_high_r[p]                   <= miss_high_r[p] + high_t'(miss_carry_r[p]);
        occ_low_r[p]                     <= occ_low_nxt[p];
        occ_adj_r[p]                     <= occ_adj_nxt[p];
        occ_high_r[p]                    <= occ_high_r[p] + OCC_HIGH_W'(occ_adj_r[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_low_r   <= '0;
      rd_high_r  <= '0;
      rd_carry_r <= '0;
      wr_low_r   <= '0;
      wr_high_r  <= '0;
      wr_carry_r <= '0;
    end else begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        for (int unsigned m = 0; m < MEM_PORTS; m++) begin
          {rd_carry_r[p][m], rd_low_r[p][m]} <=
              {1'b0, rd_low_r[p][m]} + (LOW_W + 1)'(bw_evt_r[m].rd[p]);
          {wr_carry_r[p][m], wr_low_r[p][m]} <=
              {1'b0, wr_low_r[p][m]} + (LOW_W + 1)'(bw_evt_r[m].wr[p]);
          rd_high_r[p][m] <= rd_high_r[p][m] + high_t'(rd_carry_r[p][m]);
          wr_high_r[p][m] <= wr_high_r[p][m] + high_t'(wr_carry_r[p][m]);
        end
      end
    end
  end

  // ==========================================================================
  // Snapshot
  // ==========================================================================

  // The high parts take the carry still in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
    end else if (i_snapshot) begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        snap_r[p].occ  <= COUNT_W'(occ[p]);
        snap_r[p].hit  <= {hit_high_r[p] + high_t'(hit_carry_r[p]), hit_low_r[p]};
        snap_r[p].miss <= {miss_high_r[p] + high_t'(miss_carry_r[p]), miss_low_r[p]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_snap_r <= '0;
    end else if (i_snapshot) begin
      for (int unsigned p = 0; p < PARTS; p++) begin
        for (int unsigned m = 0; m < MEM_PORTS; m++) begin
          mem_snap_r[p][m].rd <= {rd_high_r[p][m] + high_t'(rd_carry_r[p][m]), rd_low_r[p][m]};
          mem_snap_r[p][m].wr <= {wr_high_r[p][m] + high_t'(wr_carry_r[p][m]), wr_low_r[p][m]};
        end
      end
    end
  end

  // ==========================================================================
  // Missed triggers
  // ==========================================================================

  // A miss in cycle T+1 of its write is read by the next transfer, so the
  // pulse is counted without an input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missed_r <= '0;
    end else begin
      for (int unsigned r = 0; r < RINGS; r++) begin
        if (i_cap_miss[r] && (missed_r[r] != '1)) begin
          missed_r[r] <= missed_r[r] + CAP_MISSED_W'(1);
        end
      end
    end
  end

  assign o_part_count = snap_r;
  assign o_mem_count  = mem_snap_r;
  assign o_cap_missed = missed_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (LOW_W >= NUM_W + 1 && LOW_W < COUNT_W && OCC_W <= COUNT_W && OCC_W > OCC_LOW_W)
    else $fatal(1, "hly_events: LOW_W or OCC_W out of range");
  end

  logic [SLICES-1:0] both;

  always_comb begin
    for (int unsigned s = 0; s < SLICES; s++) begin
      both[s] = evt_r[s].hit && evt_r[s].miss;
    end
  end

  a_hit_or_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) both == '0);

  a_snapshot_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && !$past(i_snapshot) |-> $stable(snap_r) && $stable(mem_snap_r));

  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    a_missed_never_wraps :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) |-> missed_r[r] >= $past(missed_r[r]));

    a_missed_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $past(i_cap_miss[r]) && ($past(missed_r[r]) != '1)
        |-> missed_r[r] == $past(missed_r[r]) + CAP_MISSED_W'(1));

    a_missed_holds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && !$past(i_cap_miss[r]) |-> $stable(missed_r[r]));
  end

  a_bw_evt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_bw_evt));
`endif

endmodule
