// ============================================================================
// hly_slice_rrip.sv : RRIP victim choice over allowed ways
// ============================================================================

module hly_slice_rrip
  import hly_pkg::*;
  import hly_slice_pkg::*;
(
    input  hly_set_state_t             i_state,
    input  way_mask_t                  i_allowed,
    output logic                       o_found,
    output logic           [WAY_W-1:0] o_way,
    output hly_set_state_t             o_aged
);

  localparam logic [RRPV_W-1:0] RRPV_MAX = '1;

  way_mask_t              invalid;
  way_mask_t              distant;
  logic      [RRPV_W-1:0] oldest;
  logic      [RRPV_W-1:0] age;

  // ==========================================================================
  // Oldest allowed way
  // ==========================================================================

  always_comb begin
    oldest = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      invalid[way] = i_allowed[way] && !i_state[way].valid;
      if (i_allowed[way] && i_state[way].rrpv > oldest) begin
        oldest = i_state[way].rrpv;
      end
    end
    age = RRPV_MAX - oldest;
    for (int unsigned way = 0; way < WAYS; way++) begin
      distant[way] = i_allowed[way] && (i_state[way].rrpv == oldest);
    end
  end

  // ==========================================================================
  // Victim and ageing
  // ==========================================================================

  always_comb begin
    o_found = (i_allowed != '0);
    o_way   = '0;
    o_aged  = i_state;
    if (invalid != '0) begin
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (invalid[way]) begin
          o_way = WAY_W'(way);
        end
      end
    end else begin
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (distant[way]) begin
          o_way = WAY_W'(way);
        end
      end
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (i_allowed[way]) begin
          o_aged[way].rrpv = i_state[way].rrpv + age;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Victim in allowed ways
  always_comb begin
    if (o_found && !$isunknown({i_allowed, i_state}) && !$isunknown(o_way)) begin
      a_victim_allowed : assert final (i_allowed[o_way]);
      a_victim_distant : assert final (!i_state[o_way].valid || o_aged[o_way].rrpv == RRPV_MAX);
    end
  end
`endif

endmodule
