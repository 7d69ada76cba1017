// ============================================================================
// hly_ring_edge.sv : ring and record ring enable edges
// ============================================================================

module hly_ring_edge
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  hly_ring_cfg_t [      RINGS-1:0] i_ring,
    input  hly_rec_ring_t [STASH_PORTS-1:0] i_rec,
    output logic          [      RINGS-1:0] o_ring_rise,
    output logic          [STASH_PORTS-1:0] o_rec_rise,
    output logic          [STASH_PORTS-1:0] o_en_stable
);

  logic [      RINGS-1:0] en_r;
  logic [STASH_PORTS-1:0] rec_en_r;
  logic [      RINGS-1:0] ring_en;
  logic [STASH_PORTS-1:0] rec_en;

  // ==========================================================================
  // Enable edges
  // ==========================================================================

  // Grants wait out any enable change, so no decision mixes settings from both sides
  // of an enable edge.
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_en[r] = i_ring[r].en;
    end
    // A port sees only its own rings' enable edges, because a ring changes
    // port only while disabled
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_en[p]      = i_rec[p].en;
      o_en_stable[p] = (rec_en[p] == rec_en_r[p]);
      for (int unsigned r = 0; r < RINGS; r++) begin
        if ((i_ring[r].port == 1'(p)) && (ring_en[r] != en_r[r])) begin
          o_en_stable[p] = 1'b0;
        end
      end
    end
  end

  assign o_ring_rise = ring_en & ~en_r;
  assign o_rec_rise  = rec_en & ~rec_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r     <= '0;
      rec_en_r <= '0;
    end else begin
      en_r     <= ring_en;
      rec_en_r <= rec_en;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar r = 0; r < RINGS; r++) begin : g_ring_check
    a_port_held_while_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && en_r[r] && i_ring[r].en |-> $stable(
        i_ring[r].port
    ));
  end
`endif

endmodule
