// ============================================================================
// hly_regs_wmark.sv : ring and record ring watermark checks
// ============================================================================

module hly_regs_wmark
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  hly_ring_cfg_t [      RINGS-1:0] i_ring,
    input  hly_ring_ptr_t [      RINGS-1:0] i_ring_prod,
    input  logic          [STASH_PORTS-1:0] i_rec_en,
    input  ring_size_t    [STASH_PORTS-1:0] i_rec_size,
    input  hly_ring_ptr_t [STASH_PORTS-1:0] i_rec_cons,
    input  ptr_off_t      [STASH_PORTS-1:0] i_rec_wmark,
    input  hly_ring_ptr_t [STASH_PORTS-1:0] i_rec_prod,
    output logic                            o_ring_wmark,
    output logic          [STASH_PORTS-1:0] o_rec_wmark
);

  typedef logic [PTR_OFF_W:0] fill_t;

  fill_t [      RINGS-1:0]      ring_fill_r;
  fill_t [STASH_PORTS-1:0]      rec_fill_r;
  logic  [      RINGS-1:0][1:0] ring_on_r;
  logic  [STASH_PORTS-1:0][1:0] rec_on_r;
  logic  [      RINGS-1:0]      ring_wmark_r;
  logic  [STASH_PORTS-1:0]      rec_wmark_r;

  // Fill levels are registered, then compared a cycle later. A ring counts
  // only from its third enabled cycle, so the pointers cleared on enable have
  // reached the fill stage. A capture ring overwrites without reading
  // RING_CONS, so its fill level means nothing and it never counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_on_r    <= '0;
      rec_on_r     <= '0;
      ring_wmark_r <= '0;
      rec_wmark_r  <= '0;
    end else begin
      for (int unsigned r = 0; r < RINGS; r++) begin
        ring_on_r[r] <= {ring_on_r[r][0] && i_ring[r].en, i_ring[r].en};
        ring_wmark_r[r] <= i_ring[r].en && ring_on_r[r][1]
                         && (i_ring[r].policy != POLICY_CAPTURE)
                         && (ring_fill_r[r] >= {1'b0, i_ring[r].wmark});
      end
      for (int unsigned p = 0; p < STASH_PORTS; p++) begin
        rec_on_r[p] <= {rec_on_r[p][0] && i_rec_en[p], i_rec_en[p]};
        rec_wmark_r[p] <= i_rec_en[p] && rec_on_r[p][1]
                        && (rec_fill_r[p] >= {1'b0, i_rec_wmark[p]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_fill_r[r] <= ring_distance(i_ring[r].cons, i_ring_prod[r], ring_entries(i_ring[r].size));
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_fill_r[p] <= ring_distance(i_rec_cons[p], i_rec_prod[p], ring_entries(i_rec_size[p]));
    end
  end

  assign o_ring_wmark = (ring_wmark_r != '0);
  assign o_rec_wmark  = rec_wmark_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [RINGS-1:0] ring_en;
  logic [RINGS-1:0] ring_capture;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_en[r]      = i_ring[r].en;
      ring_capture[r] = (i_ring[r].policy == POLICY_CAPTURE);
    end
  end

  a_no_capture_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (ring_wmark_r & $past(ring_capture)) == '0);

  a_ring_mark_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (ring_wmark_r & ~$past(ring_en)) == '0);

  a_rec_mark_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> (rec_wmark_r & ~$past(i_rec_en)) == '0);
`endif

endmodule
