// ============================================================================
// fakeregfile_32x46.sv : simulation model of the 32 by 46 register file
// ============================================================================

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];

  // Read before write
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

`ifndef SYNTHESIS
  task automatic flip(input logic [4:0] flip_addr, input logic [5:0] flip_bit);
    mem[flip_addr][flip_bit] = ~mem[flip_addr][flip_bit];
  endtask
`endif

endmodule
