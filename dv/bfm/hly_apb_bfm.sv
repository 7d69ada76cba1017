// ============================================================================
// hly_apb_bfm.sv : APB4 manager for register tests
// ============================================================================

module hly_apb_bfm #(
    parameter int unsigned ADDR_W    = 16,
    parameter int unsigned DATA_W    = 32,
    parameter int unsigned MAX_WAITS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic                o_psel,
    output logic                o_penable,
    output logic                o_pwrite,
    output logic [  ADDR_W-1:0] o_paddr,
    output logic [  DATA_W-1:0] o_pwdata,
    output logic [DATA_W/8-1:0] o_pstrb,
    output logic [         2:0] o_pprot,
    input  logic                i_pready,
    input  logic [  DATA_W-1:0] i_prdata,
    input  logic                i_pslverr
);

  // Wait states of the last transfer and totals
  int unsigned     last_waits = 0;
  int unsigned     max_waits_seen = 0;
  longint unsigned transfers = 0;
  longint unsigned error_count = 0;

  bit              busy = 1'b0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // One setup cycle, then access cycles until PREADY
  task automatic transfer(input bit write_en, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [DATA_W/8-1:0] strb,
                          output logic [DATA_W-1:0] rdata, output logic err);
    int unsigned waits;
    while (busy) @(posedge i_clk);
    busy = 1'b1;
    while (!i_rst_n) @(posedge i_clk);

    @(posedge i_clk);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write_en;
    o_paddr   <= addr;
    o_pwdata  <= write_en ? wdata : '0;
    o_pstrb   <= write_en ? strb : '0;
    o_pprot   <= 3'b000;

    @(posedge i_clk);
    o_penable <= 1'b1;

    waits = 0;
    @(posedge i_clk);
    while (!i_pready) begin
      waits++;
      if (waits > MAX_WAITS) begin
        $fatal(1, "apb_bfm: no PREADY after %0d cycles at 0x%04h", MAX_WAITS, addr);
      end
      @(posedge i_clk);
    end
    rdata = i_prdata;
    err   = i_pslverr;
    if ($isunknown(err) || (!write_en && $isunknown(rdata))) begin
      $error("apb_bfm: X in the response at 0x%04h (pslverr %b prdata %h)", addr, err, rdata);
    end

    o_psel    <= 1'b0;
    o_penable <= 1'b0;
    o_pwrite  <= 1'b0;

    last_waits = waits;
    if (waits > max_waits_seen) max_waits_seen = waits;
    transfers++;
    if (err === 1'b1) error_count++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       output logic err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, '1, unused, err);
  endtask

  task automatic write_strb(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [DATA_W/8-1:0] strb, output logic err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output logic err);
    transfer(1'b0, addr, '0, '0, data, err);
  endtask

  // ==========================================================================
  // Protocol checks on the completer
  // ==========================================================================

  a_pready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable |-> !$isunknown(
      i_pready
  ))
  else $error("apb_bfm: X on PREADY");

  a_pslverr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_psel && o_penable && i_pready |-> !$isunknown(
      i_pslverr
  ))
  else $error("apb_bfm: X on PSLVERR");

endmodule
