// ============================================================================
// hly_regs_commit.sv : window table commit with drain wait
// ============================================================================

module hly_regs_commit
  import hly_pkg::*;
#(
    parameter int unsigned COMMIT_HOLD = 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  hly_win_table_t               i_shadow,
    input  logic                         i_commit,
    input  logic           [WINDOWS-1:0] i_win_busy,
    output hly_win_table_t               o_active,
    output logic           [WINDOWS-1:0] o_changed,
    output logic                         o_pending,
    output logic                         o_done
);

  localparam int unsigned HOLD_W = $clog2(COMMIT_HOLD + 1);

  hly_win_table_t               active_r;
  hly_win_table_t               active_nxt;
  logic           [WINDOWS-1:0] changed_r;
  logic           [WINDOWS-1:0] changed_nxt;
  logic                         pending_r;
  logic                         pending_nxt;
  logic           [ HOLD_W-1:0] hold_r;
  logic           [ HOLD_W-1:0] hold_nxt;
  logic           [WINDOWS-1:0] differ;

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      differ[w] = (i_shadow[w] != active_r[w]);
    end
  end

  // Busy masks are ignored for COMMIT_HOLD cycles after the COMMIT write, so a
  // transaction accepted in the write cycle reaches i_win_busy before the check
  always_comb begin
    pending_nxt = pending_r;
    changed_nxt = changed_r;
    hold_nxt    = hold_r;
    active_nxt  = active_r;
    o_done      = 1'b0;
    if (!pending_r) begin
      if (i_commit) begin
        pending_nxt = 1'b1;
        changed_nxt = differ;
        hold_nxt    = HOLD_W'(COMMIT_HOLD);
      end
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - HOLD_W'(1);
    end else if ((changed_r & i_win_busy) == '0) begin
      active_nxt  = i_shadow;
      pending_nxt = 1'b0;
      changed_nxt = '0;
      o_done      = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      pending_r <= 1'b0;
      changed_r <= '0;
      hold_r    <= '0;
    end else begin
      active_r  <= active_nxt;
      pending_r <= pending_nxt;
      changed_r <= changed_nxt;
      hold_r    <= hold_nxt;
    end
  end

  assign o_active  = active_r;
  assign o_changed = changed_r;
  assign o_pending = pending_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_commit_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !i_commit);

  a_shadow_held_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && $past(
      pending_r
  ) |-> $stable(
      i_shadow
  ));

  a_changed_only_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_r |-> changed_r == '0);

  a_swap_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> (changed_r & i_win_busy) == '0 && hold_r == '0);

  a_active_moves_only_on_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(o_done) |-> $stable(active_r));
`endif

endmodule
