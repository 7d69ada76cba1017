// ============================================================================
// hly_maint.sv : maintenance engine over the slice walkers
// ============================================================================

module hly_maint
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned SLICES = FULL_SLICES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register unit
    input  hly_maint_cmd_t                  i_cmd,
    output logic                            o_busy,
    output logic                            o_done,
    output logic           [APB_DATA_W-1:0] o_kept,

    // Commit clean-invalidate
    input  logic i_cc_valid,
    input  la_t  i_cc_first,
    input  la_t  i_cc_last,
    output logic o_cc_ready,
    output logic o_cc_done,

    // Slice walkers
    output logic                                        o_walk_start,
    output hly_walk_cmd_t                               o_walk,
    input  logic          [SLICES-1:0]                  i_walk_done,
    input  logic          [SLICES-1:0][WALK_KEPT_W-1:0] i_walk_kept
);

  localparam int unsigned SUM_W = WALK_KEPT_W + $clog2(SLICES);

  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_USER   = 2'd1,
    ST_COMMIT = 2'd2
  } state_e;

  state_e                          state_r;
  state_e                          state_nxt;
  logic                            start_r;
  logic                            start_nxt;
  hly_walk_cmd_t                   walk_r;
  hly_walk_cmd_t                   walk_nxt;
  logic                            done_r;
  logic                            done_nxt;
  logic                            cc_done_r;
  logic                            cc_done_nxt;
  logic           [     SUM_W-1:0] kept_r;
  logic           [     SUM_W-1:0] kept_nxt;
  logic           [     SUM_W-1:0] sum_r;
  logic           [     SUM_W-1:0] sum;
  logic                            user_valid;
  logic                            all_done;
  logic                            queued_r;
  logic                            queued_nxt;
  hly_maint_cmd_t                  queue_r;
  hly_maint_cmd_t                  queue_nxt;
  hly_maint_cmd_t                  user;
  logic                            user_start;

  // ==========================================================================
  // Kept count
  // ==========================================================================

  // The slice counts are final long before the last write-back is acknowledged, so a
  // registered sum is taken at the end.
  always_comb begin
    sum = '0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      sum += SUM_W'(i_walk_kept[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum;
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // A START taken in the cycle of a commit range waits for the commit walk.
  assign user       = queued_r ? queue_r : i_cmd;
  assign user_start = user.start;

  // Empty command completes at once
  assign user_valid = (user.op != MAINT_OP_NONE) && (user.scope != MAINT_SCOPE_RSVD);
  assign all_done   = (i_walk_done == '1) && !start_r;

  always_comb begin
    state_nxt   = state_r;
    start_nxt   = 1'b0;
    walk_nxt    = walk_r;
    done_nxt    = 1'b0;
    cc_done_nxt = 1'b0;
    kept_nxt    = kept_r;
    o_cc_ready  = 1'b0;
    queued_nxt  = queued_r;
    queue_nxt   = queue_r;

    if (i_cmd.start && state_r != ST_IDLE) begin
      queued_nxt = 1'b1;
      queue_nxt  = i_cmd;
    end

    unique case (state_r)
      ST_IDLE: begin
        queued_nxt = 1'b0;
        if (user_start && !user_valid) begin
          done_nxt = 1'b1;
          kept_nxt = '0;
        end else if (user_start) begin
          state_nxt = ST_USER;
          start_nxt = 1'b1;
          walk_nxt = '{
              op: hly_walk_op_e'(user.op),
              scope: hly_walk_scope_e'(user.scope),
              part: user.part,
              first: user.first,
              last: user.last
          };
        end else if (i_cc_valid) begin
          o_cc_ready = 1'b1;
          state_nxt  = ST_COMMIT;
          start_nxt  = 1'b1;
          walk_nxt   = '{op: WALK_CLEAN_INV, scope: WALK_RANGE, part: '0, first: i_cc_first, last: i_cc_last};
        end
      end
      ST_USER: begin
        if (all_done) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
          kept_nxt  = sum_r;
        end
      end
      ST_COMMIT: begin
        if (all_done) begin
          state_nxt   = ST_IDLE;
          cc_done_nxt = 1'b1;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      start_r   <= 1'b0;
      walk_r    <= '0;
      done_r    <= 1'b0;
      cc_done_r <= 1'b0;
      kept_r    <= '0;
      queued_r  <= 1'b0;
      queue_r   <= '0;
    end else begin
      state_r   <= state_nxt;
      start_r   <= start_nxt;
      walk_r    <= walk_nxt;
      done_r    <= done_nxt;
      cc_done_r <= cc_done_nxt;
      kept_r    <= kept_nxt;
      queued_r  <= queued_nxt;
      queue_r   <= queue_nxt;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_busy       = (state_r != ST_IDLE) || queued_r;
  assign o_done       = done_r;
  assign o_kept       = APB_DATA_W'(kept_r);
  assign o_cc_done    = cc_done_r;
  assign o_walk_start = start_r;
  assign o_walk       = walk_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_not_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.start |-> !queued_r);

  a_start_walks_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_start |-> i_walk_done == '1);

  a_done_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done ##1 $past(i_rst_n) |-> !o_done);

  a_cc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cc_valid && !o_cc_ready ##1 $past(i_rst_n) |->
      i_cc_valid && $stable({i_cc_first, i_cc_last}));
`endif

endmodule
