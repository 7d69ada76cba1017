// ============================================================================
// hly_slice_pkg.sv : slice-private types and SECDED sizing
// ============================================================================

package hly_slice_pkg;

  // ==========================================================================
  // Way and set state
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    logic       dirty;
    logic       poison;
    logic [1:0] rrpv;
  } hly_way_state_t;

  typedef hly_way_state_t [hly_pkg::WAYS-1:0] hly_set_state_t;

  localparam int unsigned SET_STATE_W = $bits(hly_set_state_t);

  // ==========================================================================
  // SECDED sizing
  // ==========================================================================

  // Hsiao check bits
  function automatic int unsigned secded_bits(int unsigned data_w);
    int unsigned check_w;
    check_w = 2;
    while ((1 << (check_w - 1)) < data_w + check_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  localparam int unsigned SECDED_MAX_DATA = 256;
  localparam int unsigned SECDED_MAX_CHECK = 16;

  typedef logic [SECDED_MAX_DATA-1:0][SECDED_MAX_CHECK-1:0] secded_table_t;

  // Data-bit columns of the check matrix: every odd-weight value of weight 3
  // and up, lightest first, ascending within a weight. Check bit j has the
  // unit column (1 << j).
  function automatic secded_table_t secded_columns(int unsigned check_w);
    secded_table_t columns;
    int unsigned   found;
    int unsigned   weight;
    columns = '0;
    found   = 0;
    for (int unsigned target = 3; target <= check_w; target += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        weight = 0;
        for (int unsigned bit_idx = 0; bit_idx < check_w; bit_idx++) begin
          weight += (value >> bit_idx) & 1;
        end
        if (weight == target && found < SECDED_MAX_DATA) begin
          columns[found] = SECDED_MAX_CHECK'(value);
          found++;
        end
      end
    end
    return columns;
  endfunction

endpackage
