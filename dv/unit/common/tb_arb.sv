// ============================================================================
// tb_arb.sv : arbiter testbench with ageing and single input
// ============================================================================

module tb_arb;

  localparam int unsigned CHECKS = 6;
  localparam int unsigned WATCHDOG = 400000;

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

  tb_arb_check #(
      .N(1)
  ) u_n1 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_arb_check #(
      .N(2)
  ) u_n2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_arb_check #(
      .N(5)
  ) u_n5 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  tb_arb_check #(
      .N(8)
  ) u_n8 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  tb_arb_check #(
      .N(4),
      .AGE_BOUND(1'b1)
  ) u_n4_age (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  tb_arb_check #(
      .N(8),
      .AGE_BOUND(1'b1)
  ) u_n8_age (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[5]),
      .o_errors(errors[5])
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
