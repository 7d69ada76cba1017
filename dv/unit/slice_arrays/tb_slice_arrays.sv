// ============================================================================
// tb_slice_arrays.sv : SECDED codec and slice array unit test
// ============================================================================

module tb_slice_arrays;

  localparam int unsigned CHECKS = 9;

  logic [CHECKS-1:0] done;
  int                errors[CHECKS];
  int                total;

  // Codecs: data words, state words and the tag entry widths of the builds
  secded_check #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_secded_64 (
      .done  (done[0]),
      .errors(errors[0])
  );
  secded_check #(
      .DATA_W (80),
      .CHECK_W(8)
  ) u_secded_80 (
      .done  (done[1]),
      .errors(errors[1])
  );
  secded_check #(
      .DATA_W (25),
      .CHECK_W(6)
  ) u_secded_25 (
      .done  (done[2]),
      .errors(errors[2])
  );
  secded_check #(
      .DATA_W (28),
      .CHECK_W(7)
  ) u_secded_28 (
      .done  (done[3]),
      .errors(errors[3])
  );
  secded_check #(
      .DATA_W (30),
      .CHECK_W(7)
  ) u_secded_30 (
      .done  (done[4]),
      .errors(errors[4])
  );
  secded_check #(
      .DATA_W (1),
      .CHECK_W(3)
  ) u_secded_1 (
      .done  (done[5]),
      .errors(errors[5])
  );

  // Arrays in the test and full sizes
  array_check #(
      .SETS(64),
      .ENTRY_W(28),
      .CYCLES(20000)
  ) u_arrays_64 (
      .done  (done[6]),
      .errors(errors[6])
  );
  array_check #(
      .SETS(512),
      .ENTRY_W(25),
      .CYCLES(20000)
  ) u_arrays_512 (
      .done  (done[7]),
      .errors(errors[7])
  );
  array_check #(
      .SETS(64),
      .ENTRY_W(30),
      .CYCLES(5000)
  ) u_arrays_layout (
      .done  (done[8]),
      .errors(errors[8])
  );

  initial begin
    fork
      begin
        wait (&done);
      end
      begin
        #5ms;
        $fatal(1, "watchdog: checks not finished");
      end
    join_any
    total = 0;
    foreach (errors[check]) total += errors[check];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total);
    end
    $finish;
  end

endmodule
