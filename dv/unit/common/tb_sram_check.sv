// ============================================================================
// tb_sram_check.sv : one single-port RAM against an array model
// ============================================================================

module tb_sram_check #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;

  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  word_t                    wdata;
  word_t                    rdata;

  word_t                    model       [DEPTH];
  logic                     written     [DEPTH];
  word_t                    pipe_data;
  logic                     pipe_valid;
  word_t                    expected;
  logic                     expected_ok;
  int unsigned              reads;
  int unsigned              writes;
  int unsigned              flips;

  hly_sram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic word_t random_word();
    word_t word;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    return word;
  endfunction

  // Addresses cluster at the tile edges, where row selects change
  function automatic logic [ADDR_W-1:0] random_addr();
    case ($urandom_range(
        3
    ))
      0:       return ADDR_W'(DEPTH - 1 - $urandom_range(3));
      1:       return ADDR_W'($urandom_range(3));
      default: return ADDR_W'($urandom_range(DEPTH - 1));
    endcase
  endfunction

  initial begin
    o_done      = 1'b0;
    o_errors    = 0;
    en          = 1'b0;
    we          = 1'b0;
    addr        = '0;
    wdata       = '0;
    expected_ok = 1'b0;
    reads       = 0;
    writes      = 0;
    flips       = 0;
    pipe_valid  = 1'b0;
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      written[idx] = 1'b0;
    end
    @(posedge i_clk iff i_rst_n);
    #1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      en    = ($urandom_range(99) < 80);
      we    = ($urandom_range(99) < 40);
      addr  = random_addr();
      wdata = random_word();
      if (en && !we && !written[addr]) begin
        we = 1'b1;
      end

      // A flip between accesses, checked by a later read
      if (!en && cycle % 37 == 0 && written[addr]) begin
        int unsigned bit_idx;
        bit_idx = $urandom_range(WIDTH - 1);
        u_dut.inject_flip(addr, bit_idx);
        model[addr][bit_idx] = ~model[addr][bit_idx];
        flips++;
      end

      #1;
      if (expected_ok && rdata !== expected) begin
        $error("sram %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
        o_errors++;
      end
      @(posedge i_clk);

      // Model: a read issued in cycle t shows in cycle t+2 and holds
      if (pipe_valid) begin
        expected    = pipe_data;
        expected_ok = 1'b1;
      end
      pipe_valid = en && !we;
      pipe_data  = model[addr];
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
        writes++;
      end
      if (en && !we) begin
        reads++;
      end
      #1;
    end
    if (reads < CYCLES / 8 || writes < CYCLES / 8 || flips == 0) begin
      $error("sram %0dx%0d: %0d reads, %0d writes, %0d flips", DEPTH, WIDTH, reads, writes, flips);
      o_errors++;
    end
    $display("sram %0dx%0d: %0d reads, %0d writes, %0d flips", DEPTH, WIDTH, reads, writes, flips);
    if (u_dut.USE_MACRO) begin
      $display("sram %0dx%0d: %0d by %0d tiles of %0dx%0d macros", DEPTH, WIDTH, u_dut.ROWS,
               u_dut.COLS, u_dut.MACRO_D, u_dut.MACRO_W);
    end
    o_done = 1'b1;
  end

endmodule
