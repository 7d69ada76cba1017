// ============================================================================
// tb_events.sv : event counter testbench with full and narrow splits
// ============================================================================

module tb_events;

  localparam int unsigned CHECKS = 3;
  localparam int unsigned WATCHDOG = 100000;

  logic              clk;
  logic              rst_n;
  logic [CHECKS-1:0] done;
  int                errors[CHECKS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // Narrow low parts carry into the high parts within the run
  tb_events_check #(
      .SLICES(8),
      .LOW_W (32),
      .OCC_W (32)
  ) u_full (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_events_check #(
      .SLICES(8),
      .LOW_W (5),
      .OCC_W (12)
  ) u_narrow (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_events_check #(
      .SLICES(2),
      .LOW_W (3),
      .OCC_W (32)
  ) u_two (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[2]),
      .o_errors(errors[2])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int idx = 0; idx < CHECKS; idx++) begin
      total += errors[idx];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", total);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
