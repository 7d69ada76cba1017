// ============================================================================
// hly_win_decode.sv : window table lookup and address translation
// ============================================================================

module hly_win_decode
  import hly_pkg::*;
(
    input  hly_win_table_t i_table,
    input  pa_t            i_pa,
    output hly_decode_t    o_dec
);

  localparam int unsigned OFFSET_W = PA_W - MB_W;

  mb_t                    pa_mb;
  logic     [WINDOWS-1:0] hits;
  logic     [WINDOWS-1:0] first_hit;
  mb_t      [WINDOWS-1:0] shift;
  win_idx_t               idx;
  hly_win_t               win;
  mb_t                    win_shift;

  assign pa_mb = i_pa[PA_W-1:OFFSET_W];

  // Match and offset per window
  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      hits[w]  = i_table[w].en && (i_table[w].base <= pa_mb) && (pa_mb <= i_table[w].limit);
      shift[w] = i_table[w].remap - i_table[w].base;
    end
  end

  // Lowest-numbered hit
  assign first_hit = hits & (~hits + WINDOWS'(1));

  always_comb begin
    idx       = '0;
    win       = '0;
    win_shift = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (first_hit[w]) begin
        idx       = win_idx_t'(w);
        win       = i_table[w];
        win_shift = shift[w];
      end
    end
  end

  always_comb begin
    o_dec     = '0;
    o_dec.hit = (hits != '0);
    o_dec.idx = idx;
    o_dec.win = win;
    o_dec.pa  = {pa_mb + win_shift, i_pa[OFFSET_W-1:0]};
    if (!o_dec.hit) begin
      o_dec.pa = i_pa;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(first_hit)) begin
      a_single_winner : assert ($onehot0(first_hit));
    end
  end
`endif

endmodule
