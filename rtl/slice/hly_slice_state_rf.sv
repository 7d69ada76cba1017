// ============================================================================
// hly_slice_state_rf.sv : way state array with SECDED per set
// ============================================================================

module hly_slice_state_rf #(
    parameter int unsigned SETS = 512
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_re,
    input  logic                          [$clog2(SETS)-1:0] i_rset,
    output hly_slice_pkg::hly_set_state_t                    o_rdata,
    output logic                                             o_single,
    output logic                                             o_double,
    input  logic                                             i_we,
    input  logic                          [$clog2(SETS)-1:0] i_wset,
    input  hly_slice_pkg::hly_set_state_t                    i_wdata,
    output logic                                             o_init_done
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned DATA_W = hly_slice_pkg::SET_STATE_W;
  localparam int unsigned CHECK_W = hly_slice_pkg::secded_bits(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic              init_done_r;
  logic              init_done_nxt;
  logic [ SET_W-1:0] init_set_r;
  logic [ SET_W-1:0] init_set_nxt;

  logic              write_en;
  logic [ SET_W-1:0] write_set;
  logic [DATA_W-1:0] write_data;
  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] read_code;
  logic [DATA_W-1:0] read_data;
  logic              read_single;
  logic              read_double;
  logic              read_valid_r;
  logic [DATA_W-1:0] read_data_r;
  logic              read_single_r;
  logic              read_double_r;

  // ==========================================================================
  // Initialization walk
  // ==========================================================================

  always_comb begin
    init_set_nxt  = init_set_r;
    init_done_nxt = init_done_r;
    if (!init_done_r) begin
      init_set_nxt = init_set_r + SET_W'(1);
      if (init_set_r == SET_W'(SETS - 1)) begin
        init_done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else begin
      init_done_r <= init_done_nxt;
      init_set_r  <= init_set_nxt;
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Write port
  // ==========================================================================

  // Initial walk writes zero
  always_comb begin
    if (init_done_r) begin
      write_en   = i_we;
      write_set  = i_wset;
      write_data = i_wdata;
    end else begin
      write_en   = 1'b1;
      write_set  = init_set_r;
      write_data = '0;
    end
  end

  hly_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(write_data),
      .o_code(write_code)
  );

  // ==========================================================================
  // Storage and read decode
  // ==========================================================================

  hly_rf_1r1w #(
      .WIDTH   (CODE_W),
      .DEPTH   (SETS),
      .READ_LAT(1)
  ) u_rf (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_rset),
      .o_rdata(read_code),
      .i_we   (write_en),
      .i_waddr(write_set),
      .i_wdata(write_code),
      .i_wmask({CODE_W{1'b1}})
  );

  // The word is corrected before the read register rather than after it,
  // which takes the decode off the slice pipeline's decision path. Like the
  // register file's own read pipe, this one has no reset.
  hly_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (read_code),
      .o_data  (read_data),
      .o_single(read_single),
      .o_double(read_double)
  );

  always_ff @(posedge i_clk) begin
    read_valid_r <= i_re;
    if (read_valid_r) begin
      read_data_r   <= read_data;
      read_single_r <= read_single;
      read_double_r <= read_double;
    end
  end

  assign o_rdata  = read_data_r;
  assign o_single = read_single_r;
  assign o_double = read_double_r;

  // ==========================================================================
  // Test hooks
  // ==========================================================================

`ifndef SYNTHESIS
  task automatic inject_flip(input int unsigned set, input int unsigned bit_idx);
    assert (set < SETS && bit_idx < CODE_W)
    else $error("hly_slice_state_rf: flip (%0d, %0d) out of range", set, bit_idx);
    u_rf.inject_flip(set, bit_idx);
  endtask
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_init_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_init_done ##1 $past(i_rst_n) |-> o_init_done);
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_re, i_we}));
  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> !$isunknown(i_rset));
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_we && o_init_done) |-> !$isunknown(
      i_wset
  ));
`endif

endmodule
