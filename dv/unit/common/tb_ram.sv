// ============================================================================
// tb_ram.sv : RAM wrapper testbench over flop and macro builds
// ============================================================================

module tb_ram;

  localparam int unsigned CHECKS = 18;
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

  // Single port: flops, then each macro shape
  tb_sram_check #(
      .WIDTH(40),
      .DEPTH(64)
  ) u_sp_flops (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  tb_sram_check #(
      .WIDTH(512),
      .DEPTH(512)
  ) u_sp_256x256 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  tb_sram_check #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_sp_64x256 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[2]),
      .o_errors(errors[2])
  );
  tb_sram_check #(
      .WIDTH(128),
      .DEPTH(256)
  ) u_sp_256x128 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[3]),
      .o_errors(errors[3])
  );
  tb_sram_check #(
      .WIDTH(576),
      .DEPTH(1024)
  ) u_sp_256x64 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[4]),
      .o_errors(errors[4])
  );
  tb_sram_check #(
      .WIDTH(600),
      .DEPTH(64)
  ) u_sp_128x64 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[5]),
      .o_errors(errors[5])
  );
  tb_sram_check #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_sp_256x32 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[6]),
      .o_errors(errors[6])
  );
  tb_sram_check #(
      .WIDTH(576),
      .DEPTH(8192)
  ) u_sp_2048x39 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[7]),
      .o_errors(errors[7])
  );
  tb_sram_check #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_sp_odd (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[8]),
      .o_errors(errors[8])
  );

  // Register file: flops, then each macro shape, both latencies
  tb_rf_check #(
      .WIDTH(32),
      .DEPTH(16),
      .READ_LAT(1)
  ) u_rf_flops (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[9]),
      .o_errors(errors[9])
  );
  tb_rf_check #(
      .WIDTH(30),
      .DEPTH(100),
      .READ_LAT(2)
  ) u_rf_flops_lat2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[10]),
      .o_errors(errors[10])
  );
  tb_rf_check #(
      .WIDTH(512),
      .DEPTH(64),
      .READ_LAT(1)
  ) u_rf_64x64 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[11]),
      .o_errors(errors[11])
  );
  tb_rf_check #(
      .WIDTH(512),
      .DEPTH(64),
      .READ_LAT(2)
  ) u_rf_64x64_lat2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[12]),
      .o_errors(errors[12])
  );
  tb_rf_check #(
      .WIDTH(64),
      .DEPTH(512),
      .READ_LAT(2)
  ) u_rf_128x64 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[13]),
      .o_errors(errors[13])
  );
  tb_rf_check #(
      .WIDTH(138),
      .DEPTH(32),
      .READ_LAT(1)
  ) u_rf_32x46 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[14]),
      .o_errors(errors[14])
  );
  tb_rf_check #(
      .WIDTH(46),
      .DEPTH(200),
      .READ_LAT(2)
  ) u_rf_odd (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[15]),
      .o_errors(errors[15])
  );

  // Shapes in use: memory port slot lines, stash line queue
  tb_rf_check #(
      .WIDTH(576),
      .DEPTH(32),
      .READ_LAT(1)
  ) u_rf_slot_lines (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[16]),
      .o_errors(errors[16])
  );
  tb_rf_check #(
      .WIDTH(556),
      .DEPTH(8),
      .READ_LAT(1)
  ) u_rf_line_queue (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_done(done[17]),
      .o_errors(errors[17])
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
