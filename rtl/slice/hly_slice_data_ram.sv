// ============================================================================
// hly_slice_data_ram.sv : line data array with SECDED per 64-bit word
// ============================================================================

module hly_slice_data_ram #(
    parameter int unsigned SETS = 512
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_en,
    input  logic                                             i_we,
    input  logic           [$clog2(SETS)+hly_pkg::WAY_W-1:0] i_addr,
    input  hly_pkg::line_t                                   i_wdata,
    output logic                                             o_rvalid,
    output hly_pkg::line_t                                   o_rdata,
    output logic           [        hly_pkg::DATA_WORDS-1:0] o_single,
    output logic           [        hly_pkg::DATA_WORDS-1:0] o_double
);

  localparam int unsigned WORD_W = hly_pkg::DATA_WORD_W;
  localparam int unsigned WORDS = hly_pkg::DATA_WORDS;
  localparam int unsigned CHECK_W = hly_slice_pkg::secded_bits(WORD_W);
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned STORE_W = WORDS * CODE_W;
  localparam int unsigned DEPTH = SETS * hly_pkg::WAYS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic           [WORDS-1:0][ WORD_W-1:0] write_data;
  logic           [WORDS-1:0][ CODE_W-1:0] write_code;
  logic           [WORDS-1:0][CHECK_W-1:0] write_check;
  logic           [WORDS-1:0][ WORD_W-1:0] read_data;
  logic           [WORDS-1:0][CHECK_W-1:0] read_check;
  logic           [WORDS-1:0][ WORD_W-1:0] fixed_data;
  logic           [WORDS-1:0]              word_single;
  logic           [WORDS-1:0]              word_double;

  logic           [      1:0]              read_pipe_r;
  logic           [      1:0]              read_pipe_nxt;
  logic                                    rvalid_r;
  logic           [WORDS-1:0]              single_r;
  logic           [WORDS-1:0]              double_r;
  hly_pkg::line_t                          rdata_r;

  // ==========================================================================
  // Encode, store, decode per word
  // ==========================================================================

  assign write_data = i_wdata;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    hly_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .i_data(write_data[word]),
        .o_code(write_code[word])
    );

    assign write_check[word] = write_code[word][WORD_W+:CHECK_W];

    hly_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .i_code  ({read_check[word], read_data[word]}),
        .o_data  (fixed_data[word]),
        .o_single(word_single[word]),
        .o_double(word_double[word])
    );
  end

  // Data words sit in bits [511:0] and check byte w at [512+8w +: 8], so a
  // test flip of bit b below 512 hits data bit b. The wrapper registers the
  // command in place of its read register, so the decode starts at the macro
  // outputs.
  hly_sram_sp #(
      .WIDTH  (STORE_W),
      .DEPTH  (DEPTH),
      .CMD_REG(1'b1)
  ) u_sram (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (ADDR_W'(i_addr)),
      .i_wdata({write_check, write_data}),
      .o_rdata({read_check, read_data})
  );

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_comb begin
    read_pipe_nxt = {read_pipe_r[0], i_en & ~i_we};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pipe_r <= '0;
      rvalid_r    <= 1'b0;
      single_r    <= '0;
      double_r    <= '0;
    end else begin
      read_pipe_r <= read_pipe_nxt;
      rvalid_r    <= read_pipe_r[1];
      single_r    <= read_pipe_r[1] ? word_single : '0;
      double_r    <= read_pipe_r[1] ? word_double : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pipe_r[1]) begin
      rdata_r <= fixed_data;
    end
  end

  assign o_rvalid = rvalid_r;
  assign o_rdata  = rdata_r;
  assign o_single = single_r;
  assign o_double = double_r;

  // ==========================================================================
  // Test hooks
  // ==========================================================================

`ifndef SYNTHESIS
  task automatic inject_flip(input int unsigned set, input int unsigned way,
                             input int unsigned bit_idx);
    assert (set < SETS && way < hly_pkg::WAYS && bit_idx < STORE_W)
    else $error("hly_slice_data_ram: flip (%0d, %0d, %0d) out of range", set, way, bit_idx);
    u_sram.inject_flip(set * hly_pkg::WAYS + way, bit_idx);
  endtask
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !i_we ##1 $past(i_rst_n) [*3] |-> o_rvalid);
  a_idle_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_en && !i_we) ##1 $past(i_rst_n) [*3] |-> !o_rvalid && o_single == '0 && o_double == '0);
  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !i_we ##1 $past(i_rst_n) [*3] |->
      $isunknown({o_single, o_double}) || (o_single & o_double) == '0);
`endif

endmodule
