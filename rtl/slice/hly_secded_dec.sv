// ============================================================================
// hly_secded_dec.sv : Hsiao SECDED decoder and corrector
// ============================================================================

module hly_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned P      = hly_slice_pkg::secded_bits(DATA_W)
) (
    input  logic [DATA_W+P-1:0] i_code,
    output logic [  DATA_W-1:0] o_data,
    output logic                o_single,
    output logic                o_double
);

  localparam hly_slice_pkg::secded_table_t COLUMNS = hly_slice_pkg::secded_columns(P);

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

  logic [DATA_W-1:0] data;
  logic [     P-1:0] check;
  logic [     P-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic [     P-1:0] check_hit;

  assign data  = i_code[DATA_W-1:0];
  assign check = i_code[DATA_W+:P];

  // Syndrome bits
  always_comb begin
    for (int unsigned check_idx = 0; check_idx < P; check_idx++) begin
      syndrome[check_idx] = check[check_idx] ^ (^(data & ROWS[check_idx]));
    end
  end

  // Error position
  always_comb begin
    for (int unsigned data_idx = 0; data_idx < DATA_W; data_idx++) begin
      flip[data_idx] = (syndrome == COLUMNS[data_idx][P-1:0]);
    end
    for (int unsigned check_idx = 0; check_idx < P; check_idx++) begin
      check_hit[check_idx] = (syndrome == P'(1 << check_idx));
    end
  end

  assign o_data   = data ^ flip;
  assign o_single = (|flip) | (|check_hit);
  // A syndrome that matches no column (three or more flipped bits) is
  // reported as double.
  assign o_double = (|syndrome) & ~o_single;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DATA_W + P <= (1 << (P - 1)) && DATA_W <= hly_slice_pkg::SECDED_MAX_DATA)
    else $fatal(1, "hly_secded_dec: DATA_W %0d out of range", DATA_W);
  end

  always_comb begin
    if (!$isunknown(i_code)) begin
      assert (!(o_single && o_double));
      assert ($countones(flip) <= 1);
    end
  end
`endif

endmodule
