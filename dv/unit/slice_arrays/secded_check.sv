// ============================================================================
// secded_check.sv : exhaustive single and sampled double error check
// ============================================================================

module secded_check #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = 8,
    parameter int unsigned SAMPLES = 400
) (
    output logic done,
    output int   errors
);

  localparam int unsigned P = hly_slice_pkg::secded_bits(DATA_W);
  localparam int unsigned CODE_W = DATA_W + P;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flipped;
  logic [DATA_W-1:0] fixed;
  logic              single;
  logic              double;

  hly_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(data),
      .o_code(code)
  );

  hly_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (flipped),
      .o_data  (fixed),
      .o_single(single),
      .o_double(double)
  );

  task automatic expect_result(input string what, input logic want_single, input logic want_double,
                               input logic check_data);
    #1;
    if (single !== want_single || double !== want_double || (check_data && fixed !== data)) begin
      errors++;
      if (errors <= 10) begin
        $error("secded %0d: %s: data %h code %h single %b double %b fixed %h", DATA_W, what, data,
               flipped, single, double, fixed);
      end
    end
  endtask

  initial begin
    int unsigned first;
    int unsigned second;
    done   = 1'b0;
    errors = 0;
    #1;

    // Check-bit count against the Hsiao bound
    if (P != CHECK_W) begin
      errors++;
      $error("secded %0d: %0d check bits, expected %0d", DATA_W, P, CHECK_W);
    end

    for (int unsigned sample = 0; sample < 12; sample ++) begin

      // Data pattern
      case (sample)
        0: data = '0;
        1: data = '1;
        2: data = {(DATA_W + 1) / 2{2'b01}};
        default:
        for (int unsigned bit_idx = 0; bit_idx < DATA_W; bit_idx++)
        data[bit_idx] = $urandom_range(1);
      endcase
      #1;

      // Clean word
      if (code[DATA_W-1:0] !== data) begin
        errors++;
        $error("secded %0d: data not kept in the low bits of the code", DATA_W);
      end
      flipped = code;
      expect_result("clean", 1'b0, 1'b0, 1'b1);

      // Every single-bit error
      for (int unsigned bit_idx = 0; bit_idx < CODE_W; bit_idx++) begin
        flipped = code;
        flipped[bit_idx] = ~flipped[bit_idx];
        expect_result($sformatf("single at %0d", bit_idx), 1'b1, 1'b0, 1'b1);
      end

      // Double-bit errors: every pair for the first pattern, a sample after
      if (sample == 0) begin
        for (int unsigned low = 0; low < CODE_W; low++) begin
          for (int unsigned high = low + 1; high < CODE_W; high++) begin
            flipped = code;
            flipped[low] = ~flipped[low];
            flipped[high] = ~flipped[high];
            expect_result($sformatf("double at %0d, %0d", low, high), 1'b0, 1'b1, 1'b0);
          end
        end
      end else begin
        for (int unsigned pick = 0; pick < SAMPLES; pick++) begin
          first  = $urandom_range(CODE_W - 1);
          second = $urandom_range(CODE_W - 2);
          if (second >= first) second++;
          flipped = code;
          flipped[first] = ~flipped[first];
          flipped[second] = ~flipped[second];
          expect_result($sformatf("double at %0d, %0d", first, second), 1'b0, 1'b1, 1'b0);
        end
      end
    end

    $display("secded %0d: %0d errors", DATA_W, errors);
    done = 1'b1;
  end

endmodule
