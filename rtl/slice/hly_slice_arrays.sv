// ============================================================================
// hly_slice_arrays.sv : slice tag, state and data arrays
// ============================================================================

module hly_slice_arrays
  import hly_pkg::*;
  import hly_slice_pkg::*;
#(
    parameter int unsigned SETS    = 512,
    parameter int unsigned ENTRY_W = 25
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_tag_en,
    input  logic                                                 i_tag_we,
    input  logic           [      $clog2(SETS)-1:0]              i_tag_set,
    input  logic           [              WAYS-1:0][ENTRY_W-1:0] i_tag_wdata,
    output logic           [              WAYS-1:0][ENTRY_W-1:0] o_tag_rdata,
    output logic           [              WAYS-1:0]              o_tag_single,
    output logic           [              WAYS-1:0]              o_tag_double,
    input  logic                                                 i_st_re,
    input  logic           [      $clog2(SETS)-1:0]              i_st_rset,
    output hly_set_state_t                                       o_st_rdata,
    output logic                                                 o_st_single,
    output logic                                                 o_st_double,
    input  logic                                                 i_st_we,
    input  logic           [      $clog2(SETS)-1:0]              i_st_wset,
    input  hly_set_state_t                                       i_st_wdata,
    output logic                                                 o_init_done,
    input  logic                                                 i_data_en,
    input  logic                                                 i_data_we,
    input  logic           [$clog2(SETS)+WAY_W-1:0]              i_data_addr,
    input  line_t                                                i_data_wdata,
    output line_t                                                o_data_rdata,
    output logic           [        DATA_WORDS-1:0]              o_data_single,
    output logic           [        DATA_WORDS-1:0]              o_data_double
);

  logic data_rvalid;

  hly_slice_tag_ram #(
      .SETS   (SETS),
      .ENTRY_W(ENTRY_W)
  ) u_tag (
      .i_clk   (i_clk),
      .i_en    (i_tag_en),
      .i_we    (i_tag_we),
      .i_set   (i_tag_set),
      .i_wdata (i_tag_wdata),
      .o_rdata (o_tag_rdata),
      .o_single(o_tag_single),
      .o_double(o_tag_double)
  );

  hly_slice_state_rf #(
      .SETS(SETS)
  ) u_state (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_re       (i_st_re),
      .i_rset     (i_st_rset),
      .o_rdata    (o_st_rdata),
      .o_single   (o_st_single),
      .o_double   (o_st_double),
      .i_we       (i_st_we),
      .i_wset     (i_st_wset),
      .i_wdata    (i_st_wdata),
      .o_init_done(o_init_done)
  );

  hly_slice_data_ram #(
      .SETS(SETS)
  ) u_data (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (i_data_en),
      .i_we    (i_data_we),
      .i_addr  (i_data_addr),
      .i_wdata (i_data_wdata),
      .o_rvalid(data_rvalid),
      .o_rdata (o_data_rdata),
      .o_single(o_data_single),
      .o_double(o_data_double)
  );

  // ==========================================================================
  // Test hooks
  // ==========================================================================

`ifndef SYNTHESIS
  task automatic inject_data_flip(input int unsigned set, input int unsigned way,
                                  input int unsigned bit_idx);
    u_data.inject_flip(set, way, bit_idx);
  endtask

  task automatic inject_tag_flip(input int unsigned set, input int unsigned way,
                                 input int unsigned bit_idx);
    u_tag.inject_flip(set, way, bit_idx);
  endtask

  task automatic inject_state_flip(input int unsigned set, input int unsigned bit_idx);
    u_state.inject_flip(set, bit_idx);
  endtask
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_data_read_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_en && !i_data_we ##1 $past(i_rst_n) [*3] |-> data_rvalid);
`endif

endmodule
