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
    output logic                         o_done,

    // Commit clean-invalidate
    output logic o_cc_valid,
    output la_t  o_cc_first,
    output la_t  o_cc_last,
    input  logic i_cc_ready,
    input  logic i_cc_done
);

  localparam int unsigned HOLD_W = $clog2(COMMIT_HOLD + 1);
  localparam int unsigned MB_LINES_W = PA_W - MB_W - LINE_OFF_W;

  // Phases, window by window
  typedef enum logic [2:0] {
    PH_DRAIN = 3'd0,
    PH_PICK  = 3'd1,
    PH_RANGE = 3'd2,
    PH_SEND  = 3'd3,
    PH_WALK  = 3'd4
  } phase_e;

  hly_win_table_t               active_r;
  hly_win_table_t               active_nxt;
  logic           [WINDOWS-1:0] changed_r;
  logic           [WINDOWS-1:0] changed_nxt;
  logic                         pending_r;
  logic                         pending_nxt;
  logic           [ HOLD_W-1:0] hold_r;
  logic           [ HOLD_W-1:0] hold_nxt;
  logic           [WINDOWS-1:0] differ;
  phase_e                       phase_r;
  phase_e                       phase_nxt;
  logic           [WINDOWS-1:0] todo_r;
  logic           [WINDOWS-1:0] todo_nxt;
  win_idx_t                     win_r;
  win_idx_t                     win_nxt;
  la_t                          first_r;
  la_t                          first_nxt;
  la_t                          last_r;
  la_t                          last_nxt;
  logic           [WINDOWS-1:0] uncached;
  win_idx_t                     lowest;
  mb_t                          remap;
  mb_t                          span;

  // A window whose limit lies below its base hits no address and holds no line
  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      differ[w] = (i_shadow[w] != active_r[w]);
      uncached[w] = i_shadow[w].en && !i_shadow[w].cacheable &&
          (i_shadow[w].limit >= i_shadow[w].base);
    end
    lowest = '0;
    for (int w = WINDOWS - 1; w >= 0; w--) begin
      if (todo_r[w]) begin
        lowest = win_idx_t'(w);
      end
    end
  end

  // New translated range in lines, REMAP to REMAP + LIMIT - BASE
  assign remap = i_shadow[win_r].remap;
  assign span  = i_shadow[win_r].limit - i_shadow[win_r].base;

  // Busy masks are ignored for COMMIT_HOLD cycles after the COMMIT write, so a
  // transaction accepted in the write cycle reaches i_win_busy before the check
  always_comb begin
    pending_nxt = pending_r;
    changed_nxt = changed_r;
    hold_nxt    = hold_r;
    active_nxt  = active_r;
    phase_nxt   = phase_r;
    todo_nxt    = todo_r;
    win_nxt     = win_r;
    first_nxt   = first_r;
    last_nxt    = last_r;
    o_done      = 1'b0;
    if (!pending_r) begin
      if (i_commit) begin
        pending_nxt = 1'b1;
        changed_nxt = differ;
        hold_nxt    = HOLD_W'(COMMIT_HOLD);
        phase_nxt   = PH_DRAIN;
      end
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - HOLD_W'(1);
    end else begin
      unique case (phase_r)
        PH_DRAIN: begin
          if ((changed_r & i_win_busy) == '0) begin
            todo_nxt  = changed_r & uncached;
            phase_nxt = PH_PICK;
          end
        end
        PH_PICK: begin
          if (todo_r == '0) begin
            active_nxt  = i_shadow;
            pending_nxt = 1'b0;
            changed_nxt = '0;
            phase_nxt   = PH_DRAIN;
            o_done      = 1'b1;
          end else begin
            win_nxt   = lowest;
            phase_nxt = PH_RANGE;
          end
        end
        PH_RANGE: begin
          first_nxt = {remap, MB_LINES_W'(0)};
          last_nxt = {remap + span, {MB_LINES_W{1'b1}}};
          todo_nxt[win_r] = 1'b0;
          phase_nxt = PH_SEND;
        end
        PH_SEND: begin
          if (i_cc_ready) begin
            phase_nxt = PH_WALK;
          end
        end
        default: begin
          if (i_cc_done) begin
            phase_nxt = PH_PICK;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      pending_r <= 1'b0;
      changed_r <= '0;
      hold_r    <= '0;
      phase_r   <= PH_DRAIN;
      todo_r    <= '0;
      win_r     <= '0;
      first_r   <= '0;
      last_r    <= '0;
    end else begin
      active_r  <= active_nxt;
      pending_r <= pending_nxt;
      changed_r <= changed_nxt;
      hold_r    <= hold_nxt;
      phase_r   <= phase_nxt;
      todo_r    <= todo_nxt;
      win_r     <= win_nxt;
      first_r   <= first_nxt;
      last_r    <= last_nxt;
    end
  end

  assign o_active   = active_r;
  assign o_changed  = changed_r;
  assign o_pending  = pending_r;
  assign o_cc_valid = pending_r && hold_r == '0 && phase_r == PH_SEND;
  assign o_cc_first = first_r;
  assign o_cc_last  = last_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_commit_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !i_commit);

  a_shadow_held_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && pending_r && $past(pending_r) |-> $stable(i_shadow));

  a_changed_only_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_r |-> changed_r == '0);

  a_swap_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> (changed_r & i_win_busy) == '0 && hold_r == '0);

  a_clean_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cc_valid |-> (changed_r & i_win_busy) == '0);

  a_cc_done_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cc_done |-> pending_r && phase_r == PH_WALK);

  a_active_moves_only_on_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && !$past(o_done) |-> $stable(active_r));
`endif

endmodule
