// ============================================================================
// fakeram7_128x64.sv : simulation model of the 128 by 64 RAM macro
// ============================================================================

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

`ifndef SYNTHESIS
  task automatic flip(input logic [6:0] flip_addr, input logic [5:0] flip_bit);
    mem[flip_addr][flip_bit] = ~mem[flip_addr][flip_bit];
  endtask
`endif

endmodule
