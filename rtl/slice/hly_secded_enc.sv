// ============================================================================
// hly_secded_enc.sv : Hsiao SECDED encoder
// ============================================================================

module hly_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned P      = hly_slice_pkg::secded_bits(DATA_W)
) (
    input  logic [  DATA_W-1:0] i_data,
    output logic [DATA_W+P-1:0] o_code
);

  localparam hly_slice_pkg::secded_table_t COLUMNS = hly_slice_pkg::secded_columns(P);

  // Check matrix rows
  function automatic logic [P-1:0][DATA_W-1:0] row_masks();
    logic [P-1:0][DATA_W-1:0] rows;
    rows = '0;
    for (int unsigned data_idx = 0; data_idx < DATA_W; data_idx++) begin
      for (int unsigned check_idx = 0; check_idx < P; check_idx++) begin
        rows[check_idx][data_idx] = COLUMNS[data_idx][check_idx];
      end
    end
    return rows;
  endfunction

  localparam logic [P-1:0][DATA_W-1:0] ROWS = row_masks();

  logic [P-1:0] check;

  always_comb begin
    for (int unsigned check_idx = 0; check_idx < P; check_idx++) begin
      check[check_idx] = ^(i_data & ROWS[check_idx]);
    end
  end

  // Data unchanged, check bits above
  assign o_code = {check, i_data};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DATA_W + P <= (1 << (P - 1)) && DATA_W <= hly_slice_pkg::SECDED_MAX_DATA)
    else $fatal(1, "hly_secded_enc: DATA_W %0d out of range", DATA_W);
  end
`endif

endmodule
