// ============================================================================
// mem_bw_tb.sv : random run of the bucket proof wrapper
// ============================================================================

module mem_bw_tb;
  import hly_pkg::*;

  localparam int unsigned CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Wrappers at the proof's widths and at the shipped widths
  // ==========================================================================

  logic [1:0] small_rate;
  logic [2:0] small_burst;
  logic [1:0] small_charge;
  logic       small_issue;
  logic       small_take;

  hly_mem_bw_formal u_small (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rate  (small_rate),
      .i_burst (small_burst),
      .i_charge(small_charge),
      .i_issue (small_issue),
      .i_take  (small_take)
  );

  logic [ BW_RATE_W-1:0] full_rate;
  logic [BW_BURST_W-1:0] full_burst;
  logic [           1:0] full_charge;
  logic                  full_issue;
  logic                  full_take;

  // The sources may hold all but the two lines of the charge and vector registers
  hly_mem_bw_formal #(
      .COUNT_W  (BW_COUNT_W),
      .FRAC_W   (BW_FRAC_W),
      .RATE_W   (BW_RATE_W),
      .BURST_W  (BW_BURST_W),
      .OVERSHOOT(BW_OVERSHOOT),
      .PIPE     (BW_OVERSHOOT - 2)
  ) u_full (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_rate  (full_rate),
      .i_burst (full_burst),
      .i_charge(full_charge),
      .i_issue (full_issue),
      .i_take  (full_take)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int small_lowest = 0;
  int full_lowest = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_small.held_count) < small_lowest) small_lowest = int'(u_small.held_count);
      if (int'(u_full.held_count) < full_lowest) full_lowest = int'(u_full.held_count);
    end
  end

  // Settings move now and then, charges and sources every cycle
  initial begin
    small_rate   = '0;
    small_burst  = '0;
    small_charge = '0;
    small_issue  = 1'b0;
    small_take   = 1'b0;
    full_rate    = '0;
    full_burst   = '0;
    full_charge  = '0;
    full_issue   = 1'b0;
    full_take    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(31) == 0) begin
        small_rate  = 2'($urandom);
        small_burst = 3'($urandom);
      end
      if ($urandom_range(255) == 0) begin
        full_rate  = BW_RATE_W'($urandom_range(4095));
        full_burst = BW_BURST_W'(($urandom_range(3) == 0) ? $urandom_range(1023) : $urandom_range(1, 32));
      end
      small_charge = 2'($urandom);
      small_issue  = $urandom_range(3) != 0;
      small_take   = $urandom_range(1) != 0;
      full_charge  = 2'($urandom);
      full_issue   = $urandom_range(3) != 0;
      full_take    = $urandom_range(3) != 0;
    end
    $display("lowest held count: %0d/4 lines at the small widths, %0d/4096 lines at the shipped widths",
             small_lowest, full_lowest);
    if (small_lowest > -4 * 4) begin
      $error("the small held bucket never came near its overshoot bound");
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
