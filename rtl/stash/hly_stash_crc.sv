// ============================================================================
// hly_stash_crc.sv : CRC-32 of stash bursts, one beat per cycle
// ============================================================================

module hly_stash_crc
  import hly_pkg::*;
  import hly_stash_crc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Payload beats
    input logic                    i_valid,
    input logic                    i_first,
    input logic                    i_last,
    input logic [STASH_DATA_W-1:0] i_data,

    // Burst result
    output logic             o_valid,
    output logic [CRC_W-1:0] o_crc
);

  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  // ==========================================================================
  // Data term
  // ==========================================================================

  logic [CRC_W-1:0] data_term;
  logic [CRC_W-1:0] data_term_r;
  logic             valid_r;
  logic             first_r;
  logic             last_r;

  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      data_term[row] = ^(i_data & CRC_DATA_ROWS[row]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_term_r <= data_term;
      first_r     <= i_first;
      last_r      <= i_last;
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  logic [CRC_W-1:0] state_r;
  logic [CRC_W-1:0] state_in;
  logic [CRC_W-1:0] state_nxt;
  logic             done_r;

  assign state_in = first_r ? CRC_INIT : state_r;

  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      state_nxt[row] = ^(state_in & CRC_STATE_ROWS[row]) ^ data_term_r[row];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r) begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= valid_r && last_r;
    end
  end

  assign o_valid = done_r;
  assign o_crc   = ~state_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Burst framing
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_valid) begin
      open_r <= !i_last;
    end
  end

  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_first == !open_r));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_valid
  ) && (!i_valid || !$isunknown(
      {i_first, i_last}
  )));
`endif

endmodule
