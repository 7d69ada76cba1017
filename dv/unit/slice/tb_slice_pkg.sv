// ============================================================================
// tb_slice_pkg.sv : slice testbench settings and address functions
// ============================================================================

package tb_slice_pkg;

  import hly_pkg::*;

  // ==========================================================================
  // Build under test
  // ==========================================================================

  localparam int unsigned SLICES = 8;
  localparam int unsigned SETS = 64;
  localparam int unsigned SLICE_ID = 5;
  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned LTAG_W = LA_W - SB - XB;

  // Stash-class requests may hold every MSHR but the host-read reserve
  localparam int unsigned STASH_MSHRS = MSHRS - HOST_RD_MSHRS;

  // Error answers expected of a request
  typedef enum int {
    EXPECT_OKAY,
    EXPECT_SLVERR,
    EXPECT_EITHER
  } expect_e;

  // Write-back seen by the memory stand-in
  typedef struct {
    la_t    la;
    line_t  data;
    mask_t  mask;
    logic   err;
    longint sent;
  } write_log_t;

  // ==========================================================================
  // Address map
  // ==========================================================================

  function automatic logic [SB-1:0] tag_fold(input logic [LTAG_W-1:0] line_tag);
    logic [SB-1:0] fold;
    fold = '0;
    for (int unsigned bit_idx = 0; bit_idx < LTAG_W; bit_idx++) begin
      fold[bit_idx%SB] ^= line_tag[bit_idx];
    end
    return fold;
  endfunction

  function automatic int unsigned slice_of_line(input la_t la);
    logic [LTAG_W-1:0] line_tag;
    line_tag = la[LA_W-1:SB+XB];
    return int'(la[SB-1:0] ^ tag_fold(line_tag));
  endfunction

  function automatic int unsigned set_of_line(input la_t la);
    return int'(la[SB+XB-1:SB]);
  endfunction

  // Line of this slice with the given set and tag
  function automatic la_t line_at(input int unsigned set, input logic [LTAG_W-1:0] line_tag);
    la_t la;
    la = {line_tag, XB'(set), SB'(SLICE_ID) ^ tag_fold(line_tag)};
    return la;
  endfunction

  // ==========================================================================
  // Memory contents before any write
  // ==========================================================================

  function automatic line_t initial_line(input la_t la);
    line_t        line;
    logic  [31:0] state;
    state = la[31:0] ^ 32'h9E37_79B9 ^ {la[LA_W-1:32], 24'h5A_1CE0};
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      line[32*word+:32] = state;
    end
    return line;
  endfunction

  function automatic mask_t random_mask();
    mask_t mask;
    for (int unsigned part = 0; part < MASK_W / 32; part++) mask[32*part+:32] = $urandom;
    return mask;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned word = 0; word < LINE_W / 32; word++) line[32*word+:32] = $urandom;
    return line;
  endfunction

endpackage
