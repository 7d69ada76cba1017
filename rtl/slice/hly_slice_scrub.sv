// ============================================================================
// hly_slice_scrub.sv : scrub walker over sets and ways
// ============================================================================

module hly_slice_scrub
  import hly_pkg::*;
#(
    parameter int unsigned SETS = 512
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_enable,
    input  logic [     SCRUB_W-1:0] i_interval,
    input  age_t                    i_age_limit,
    output logic                    o_valid,
    output logic                    o_aged,
    output logic [$clog2(SETS)-1:0] o_set,
    output logic [       WAY_W-1:0] o_way,
    input  logic                    i_take
);

  localparam int unsigned XB = $clog2(SETS);

  logic [SCRUB_W-1:0] wait_r;
  logic               due_r;
  age_t               age_r;
  logic [     XB-1:0] set_r;
  logic [  WAY_W-1:0] way_r;

  // Visit due each interval
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      due_r  <= 1'b0;
      age_r  <= '0;
      set_r  <= '0;
      way_r  <= '0;
    end else begin
      if (i_take) begin
        due_r <= 1'b0;
        age_r <= '0;
        way_r <= way_r + WAY_W'(1);
        if (way_r == WAY_W'(WAYS - 1)) begin
          set_r <= set_r + XB'(1);
        end
      end else if (due_r && age_r != '1) begin
        age_r <= age_r + age_t'(1);
      end

      if (!i_enable || i_interval == '0) begin
        wait_r <= '0;
      end else if (!due_r && !i_take) begin
        if (wait_r + SCRUB_W'(1) >= i_interval) begin
          wait_r <= '0;
          due_r  <= 1'b1;
        end else begin
          wait_r <= wait_r + SCRUB_W'(1);
        end
      end
    end
  end

  assign o_valid = due_r;
  assign o_aged  = due_r && (age_r >= i_age_limit);
  assign o_set   = set_r;
  assign o_way   = way_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> due_r);

  a_off_when_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_interval == '0 && !due_r ##1 $past(i_rst_n) |-> !due_r);
`endif

endmodule
