// ============================================================================
// tb_rf_check.sv : one 1R1W register file against an array model
// ============================================================================

module tb_rf_check #(
    parameter int unsigned WIDTH    = 64,
    parameter int unsigned DEPTH    = 64,
    parameter int unsigned READ_LAT = 1,
    parameter int unsigned CYCLES   = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;

  logic                     re;
  logic        [ADDR_W-1:0] raddr;
  word_t                    rdata;
  logic                     we;
  logic        [ADDR_W-1:0] waddr;
  word_t                    wdata;
  word_t                    wmask;

  word_t                    model       [   DEPTH];
  logic                     written     [   DEPTH];
  word_t                    pipe_data   [READ_LAT];
  logic                     pipe_valid  [READ_LAT];
  word_t                    expected;
  logic                     expected_ok;
  int unsigned              reads;
  int unsigned              writes;
  int unsigned              collisions;
  int unsigned              flips;

  hly_rf_1r1w #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .READ_LAT(READ_LAT)
  ) u_dut (
      .i_clk  (i_clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask)
  );

  function automatic word_t random_word();
    word_t word;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      word = (word << 32) | word_t'($urandom);
    end
    return word;
  endfunction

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
    re          = 1'b0;
    we          = 1'b0;
    raddr       = '0;
    waddr       = '0;
    wdata       = '0;
    wmask       = '0;
    expected_ok = 1'b0;
    reads       = 0;
    writes      = 0;
    collisions  = 0;
    flips       = 0;
    for (int unsigned stage = 0; stage < READ_LAT; stage++) begin
      pipe_valid[stage] = 1'b0;
    end
    @(posedge i_clk iff i_rst_n);
    #1;

    // Fill every entry once with a full mask
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      we    = 1'b1;
      waddr = ADDR_W'(idx);
      wdata = random_word();
      wmask = '1;
      @(posedge i_clk);
      model[idx]   = wdata;
      written[idx] = 1'b1;
      #1;
    end
    we = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      re    = ($urandom_range(99) < 60);
      raddr = random_addr();
      we    = ($urandom_range(99) < 60);
      waddr = ($urandom_range(7) == 0) ? raddr : random_addr();
      wdata = random_word();
      case ($urandom_range(
          2
      ))
        0:       wmask = '1;
        1:       wmask = random_word();
        default: wmask = random_word() & random_word();
      endcase

      if (!we && cycle % 41 == 0) begin
        int unsigned bit_idx;
        bit_idx = $urandom_range(WIDTH - 1);
        u_dut.inject_flip(raddr, bit_idx);
        model[raddr][bit_idx] = ~model[raddr][bit_idx];
        flips++;
      end

      #1;
      if (expected_ok && rdata !== expected) begin
        $error("rf %0dx%0d lat %0d: read data %h, expected %h", DEPTH, WIDTH, READ_LAT, rdata,
               expected);
        o_errors++;
      end
      @(posedge i_clk);

      // Model: a read issued in cycle t shows in cycle t+READ_LAT and holds,
      // and a read of the address being written returns the old data
      for (int stage = READ_LAT - 1; stage > 0; stage--) begin
        pipe_valid[stage] = pipe_valid[stage-1];
        pipe_data[stage]  = pipe_data[stage-1];
      end
      pipe_valid[0] = re;
      pipe_data[0]  = model[raddr];
      if (pipe_valid[READ_LAT-1]) begin
        expected    = pipe_data[READ_LAT-1];
        expected_ok = 1'b1;
      end
      if (we) begin
        model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
        writes++;
      end
      if (re) begin
        reads++;
      end
      if (re && we && raddr == waddr) begin
        collisions++;
      end
      #1;
    end
    if (reads < CYCLES / 4 || writes < CYCLES / 4 || collisions == 0 || flips == 0) begin
      $error("rf %0dx%0d lat %0d: %0d reads, %0d writes, %0d collisions, %0d flips", DEPTH, WIDTH,
             READ_LAT, reads, writes, collisions, flips);
      o_errors++;
    end
    $display("rf %0dx%0d lat %0d: %0d reads, %0d writes, %0d collisions, %0d flips", DEPTH, WIDTH,
             READ_LAT, reads, writes, collisions, flips);
    if (u_dut.USE_MACRO) begin
      $display("rf %0dx%0d: %0d by %0d tiles of %0dx%0d macros", DEPTH, WIDTH, u_dut.ROWS,
               u_dut.COLS, u_dut.MACRO_D, u_dut.MACRO_W);
    end
    o_done = 1'b1;
  end

endmodule
