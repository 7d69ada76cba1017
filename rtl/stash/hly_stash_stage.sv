// ============================================================================
// hly_stash_stage.sv : stash staging buffer in four line banks
// ============================================================================

module hly_stash_stage
  import hly_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write, always taken
    input logic                          i_wr_valid,
    input stage_idx_t                    i_wr_line,
    input logic       [STASH_DATA_W-1:0] i_wr_data,

    // Read request
    input  logic       i_rd_valid,
    input  stage_idx_t i_rd_line,
    output logic       o_rd_ready,

    // Read data
    output logic                    o_rd_valid,
    output logic [STASH_DATA_W-1:0] o_rd_data
);

  localparam int unsigned BANK_W = $clog2(STAGE_BANKS);
  localparam int unsigned BANK_LINES = STAGE_LINES / STAGE_BANKS;
  localparam int unsigned BANK_ADDR_W = STAGE_W - BANK_W;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // ==========================================================================
  // Bank select
  // ==========================================================================

  bank_t      wr_bank;
  bank_t      rd_bank;
  bank_addr_t wr_addr;
  bank_addr_t rd_addr;
  logic       rd_take;

  assign wr_bank    = i_wr_line[BANK_W-1:0];
  assign rd_bank    = i_rd_line[BANK_W-1:0];
  assign wr_addr    = i_wr_line[STAGE_W-1:BANK_W];
  assign rd_addr    = i_rd_line[STAGE_W-1:BANK_W];

  assign o_rd_ready = !(i_wr_valid && (wr_bank == rd_bank));
  assign rd_take    = i_rd_valid && o_rd_ready;

  // ==========================================================================
  // Banks
  // ==========================================================================

  // The senders drive both ports from flops, so each macro pin sees one
  // select level and the read keeps the wrapper's own latency.
  logic [STAGE_BANKS-1:0][STASH_DATA_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < STAGE_BANKS; bank++) begin : g_bank
    logic       wr_hit;
    logic       rd_hit;
    bank_addr_t addr;

    assign wr_hit = i_wr_valid && (wr_bank == bank_t'(bank));
    assign rd_hit = rd_take && (rd_bank == bank_t'(bank));
    assign addr   = wr_hit ? wr_addr : rd_addr;

    hly_sram_sp #(
        .WIDTH(STASH_DATA_W),
        .DEPTH(BANK_LINES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (wr_hit || rd_hit),
        .i_we   (wr_hit),
        .i_addr (addr),
        .i_wdata(i_wr_data),
        .o_rdata(bank_rdata[bank])
    );
  end

  // ==========================================================================
  // Read pipe
  // ==========================================================================

  logic  [STAGE_RD_LAT-1:0] rd_valid_r;
  bank_t [STAGE_RD_LAT-1:0] rd_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[STAGE_RD_LAT-2:0], rd_take};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_r <= {rd_bank_r[STAGE_RD_LAT-2:0], rd_bank};
  end

  assign o_rd_valid = rd_valid_r[STAGE_RD_LAT-1];
  assign o_rd_data  = bank_rdata[rd_bank_r[STAGE_RD_LAT-1]];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Read latency and banks
  initial begin
    assert (STAGE_RD_LAT == 2 && (1 << BANK_W) == STAGE_BANKS)
    else $fatal(1, "hly_stash_stage: STAGE_RD_LAT must be 2 and STAGE_BANKS a power of two");
  end

  a_write_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && i_wr_valid && (wr_bank == rd_bank) |-> !o_rd_ready);

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_wr_valid, i_rd_valid}
  ) && (!i_wr_valid || !$isunknown(
      i_wr_line
  )) && (!i_rd_valid || !$isunknown(
      i_rd_line
  )));
`endif

endmodule
