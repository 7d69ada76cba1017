// ============================================================================
// tb_fifo.sv : FIFO testbench over depths, bypass and storage
// ============================================================================

module tb_fifo;

  localparam int unsigned CHECKS = 12;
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

  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (1),
      .BYPASS(1'b0)
  ) u_d1 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (1),
      .BYPASS(1'b1)
  ) u_d1_bypass (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (2),
      .BYPASS(1'b0)
  ) u_d2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (3),
      .BYPASS(1'b1)
  ) u_d3_bypass (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (8),
      .BYPASS(1'b0)
  ) u_d8 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (5),
      .BYPASS(1'b1)
  ) u_d5_bypass (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[5]),
      .o_errors(errors[5])
  );

  // Register-file FIFOs: flops, odd depth, and the macro shape of the stash line queue
  tb_fifo_check #(
      .KIND ("rf"),
      .WIDTH(16),
      .DEPTH(2)
  ) u_rf_d2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[6]),
      .o_errors(errors[6])
  );
  tb_fifo_check #(
      .KIND ("rf"),
      .WIDTH(40),
      .DEPTH(5)
  ) u_rf_d5 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[7]),
      .o_errors(errors[7])
  );
  tb_fifo_check #(
      .KIND ("rf"),
      .WIDTH(556),
      .DEPTH(8)
  ) u_rf_d8_macro (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[8]),
      .o_errors(errors[8])
  );

  // One-cycle resets in the middle of traffic
  tb_fifo_check #(
      .KIND  ("fifo"),
      .DEPTH (4),
      .RESETS(1'b1),
      .PERIOD(40),
      .CYCLES(8000)
  ) u_reset_fifo (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[9]),
      .o_errors(errors[9])
  );
  tb_fifo_check #(
      .KIND  ("reg"),
      .DEPTH (4),
      .RESETS(1'b1),
      .PERIOD(40),
      .CYCLES(8000)
  ) u_reset_reg (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[10]),
      .o_errors(errors[10])
  );
  tb_fifo_check #(
      .KIND  ("rf"),
      .DEPTH (4),
      .RESETS(1'b1),
      .PERIOD(40),
      .CYCLES(8000)
  ) u_reset_rf (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[11]),
      .o_errors(errors[11])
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
