// ============================================================================
// hly_slice_tag_ram.sv : tag array with SECDED per way entry
// ============================================================================

module hly_slice_tag_ram #(
    parameter int unsigned SETS    = 512,
    parameter int unsigned ENTRY_W = 25
) (
    input  logic                                  i_clk,
    input  logic                                  i_en,
    input  logic                                  i_we,
    input  logic [ $clog2(SETS)-1:0]              i_set,
    input  logic [hly_pkg::WAYS-1:0][ENTRY_W-1:0] i_wdata,
    output logic [hly_pkg::WAYS-1:0][ENTRY_W-1:0] o_rdata,
    output logic [hly_pkg::WAYS-1:0]              o_single,
    output logic [hly_pkg::WAYS-1:0]              o_double
);

  localparam int unsigned WAYS = hly_pkg::WAYS;
  localparam int unsigned CHECK_W = hly_slice_pkg::secded_bits(ENTRY_W);
  localparam int unsigned CODE_W = ENTRY_W + CHECK_W;
  localparam int unsigned ROW_W = WAYS * CODE_W;

  logic [WAYS-1:0][CODE_W-1:0] write_row;
  logic [WAYS-1:0][CODE_W-1:0] read_row;

  // ==========================================================================
  // Encode, store, decode
  // ==========================================================================

  // Way layout in row
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    hly_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .i_data(i_wdata[way]),
        .o_code(write_row[way])
    );

    hly_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_dec (
        .i_code  (read_row[way]),
        .o_data  (o_rdata[way]),
        .o_single(o_single[way]),
        .o_double(o_double[way])
    );
  end

  hly_sram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(SETS)
  ) u_sram (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_set),
      .i_wdata(write_row),
      .o_rdata(read_row)
  );

  // ==========================================================================
  // Test hooks
  // ==========================================================================

`ifndef SYNTHESIS
  task automatic inject_flip(input int unsigned set, input int unsigned way,
                             input int unsigned bit_idx);
    assert (set < SETS && way < WAYS && bit_idx < CODE_W)
    else $error("hly_slice_tag_ram: flip (%0d, %0d, %0d) out of range", set, way, bit_idx);
    u_sram.inject_flip(set, way * CODE_W + bit_idx);
  endtask
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_set}));
`endif

endmodule
