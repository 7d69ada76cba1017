// ============================================================================
// hly_slice_walk.sv : maintenance walker over the sets of a slice
// ============================================================================

module hly_slice_walk
  import hly_pkg::*;
  import hly_slice_pipe_pkg::*;
#(
    parameter int unsigned SLICES = 8,
    parameter int unsigned SETS   = 512
) (
    input logic i_clk,
    input logic i_rst_n,
    input age_t i_age_limit,

    // Walk command
    input  logic          i_start,
    input  hly_walk_cmd_t i_cmd,
    output hly_walk_cmd_t o_cmd,

    // Visit to the issue stage
    output logic                          o_valid,
    output logic                          o_aged,
    output logic       [$clog2(SETS)-1:0] o_set,
    output walk_slot_t                    o_slot,
    input  logic                          i_take,

    // Slot state for compare
    output logic      [WALK_SLOTS-1:0] o_first,
    output way_mask_t                  o_mask [WALK_SLOTS],

    // Outcome of each visit
    input walk_res_t i_res,

    // Way locks and owed write-backs
    input  mshr_vec_t                   i_mshr_locked,
    input  la_t                         i_mshr_la    [MSHRS],
    input  wbb_vec_t                    i_wbb_valid,
    output logic                        o_done,
    output logic      [WALK_KEPT_W-1:0] o_kept
);

  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned COOL = ST_LAST - 1;
  localparam int unsigned COOL_W = $clog2(COOL + 1);
  localparam int unsigned DRAIN = ST_LAST;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);

  typedef logic [XB-1:0] set_t;

  typedef enum logic [1:0] {
    PH_IDLE  = 2'd0,
    PH_VISIT = 2'd1,
    PH_DRAIN = 2'd2,
    PH_ACKS  = 2'd3
  } phase_e;

  // ==========================================================================
  // State
  // ==========================================================================

  phase_e                          phase_r;
  phase_e                          phase_nxt;
  hly_walk_cmd_t                   cmd_r;
  hly_walk_cmd_t                   cmd_nxt;
  logic          [           XB:0] next_set_r;
  logic          [           XB:0] next_set_nxt;
  logic          [ WALK_SLOTS-1:0] slot_valid_r;
  logic          [ WALK_SLOTS-1:0] slot_valid_nxt;
  logic          [ WALK_SLOTS-1:0] slot_fly_r;
  logic          [ WALK_SLOTS-1:0] slot_fly_nxt;
  logic          [ WALK_SLOTS-1:0] slot_first_r;
  logic          [ WALK_SLOTS-1:0] slot_first_nxt;
  set_t                            slot_set_r     [WALK_SLOTS];
  set_t                            slot_set_nxt   [WALK_SLOTS];
  way_mask_t                       slot_mask_r    [WALK_SLOTS];
  way_mask_t                       slot_mask_nxt  [WALK_SLOTS];
  logic          [     COOL_W-1:0] slot_cool_r    [WALK_SLOTS];
  logic          [     COOL_W-1:0] slot_cool_nxt  [WALK_SLOTS];
  logic          [ WALK_SLOTS-1:0] slot_block_r;
  logic          [ WALK_SLOTS-1:0] slot_block_nxt;
  age_t                            age_r;
  age_t                            age_nxt;
  logic          [    DRAIN_W-1:0] drain_r;
  logic          [    DRAIN_W-1:0] drain_nxt;
  wbb_vec_t                        owed_r;
  wbb_vec_t                        owed_nxt;
  logic          [WALK_KEPT_W-1:0] kept_r;
  logic          [WALK_KEPT_W-1:0] kept_nxt;

  logic          [ WALK_SLOTS-1:0] ready;
  logic                            free_found;
  walk_slot_t                      free_slot;
  logic                            offer;
  walk_slot_t                      offer_slot;

  // ==========================================================================
  // Slot choice
  // ==========================================================================

  // Slot ready to offer
  always_comb begin
    for (int unsigned slot = 0; slot < WALK_SLOTS; slot++) begin
      ready[slot] = slot_valid_r[slot] && !slot_fly_r[slot] && slot_cool_r[slot] == '0 &&
          !slot_block_r[slot];
    end
    offer      = 1'b0;
    offer_slot = '0;
    free_found = 1'b0;
    free_slot  = '0;
    for (int slot = WALK_SLOTS - 1; slot >= 0; slot--) begin
      if (ready[slot]) begin
        offer      = 1'b1;
        offer_slot = WALK_SLOT_W'(slot);
      end
      if (!slot_valid_r[slot]) begin
        free_found = 1'b1;
        free_slot  = WALK_SLOT_W'(slot);
      end
    end
  end

  // Locks are set by fills of the same set, which the set interlock keeps
  // apart from a visit, so a lock seen a cycle late never meets the visit
  always_comb begin
    for (int unsigned slot = 0; slot < WALK_SLOTS; slot++) begin
      slot_block_nxt[slot] = 1'b0;
      for (int unsigned idx = 0; idx < MSHRS; idx++) begin
        if (i_mshr_locked[idx] && i_mshr_la[idx][SB+XB-1:SB] == slot_set_r[slot]) begin
          slot_block_nxt[slot] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  always_comb begin
    phase_nxt      = phase_r;
    cmd_nxt        = cmd_r;
    next_set_nxt   = next_set_r;
    slot_valid_nxt = slot_valid_r;
    slot_fly_nxt   = slot_fly_r;
    slot_first_nxt = slot_first_r;
    slot_set_nxt   = slot_set_r;
    slot_mask_nxt  = slot_mask_r;
    age_nxt        = age_r;
    drain_nxt      = drain_r;
    owed_nxt       = owed_r & i_wbb_valid;
    kept_nxt       = kept_r;

    for (int unsigned slot = 0; slot < WALK_SLOTS; slot++) begin
      slot_cool_nxt[slot] = (slot_cool_r[slot] != '0) ? slot_cool_r[slot] - COOL_W'(1) : '0;
    end

    // Visit taken
    if (i_take) begin
      slot_fly_nxt[offer_slot]  = 1'b1;
      slot_cool_nxt[offer_slot] = COOL_W'(COOL);
      age_nxt                   = '0;
    end else if (offer && age_r != '1) begin
      age_nxt = age_r + age_t'(1);
    end

    // Visit outcome
    if (i_res.valid && slot_fly_r[i_res.slot]) begin
      slot_fly_nxt[i_res.slot]   = 1'b0;
      slot_first_nxt[i_res.slot] = 1'b0;
      slot_mask_nxt[i_res.slot]  = i_res.mask;
      slot_valid_nxt[i_res.slot] = (i_res.mask != '0);
      kept_nxt                   = kept_r + WALK_KEPT_W'(i_res.kept);
    end

    // Next set into free slot
    if (phase_r == PH_VISIT && free_found && next_set_r != (XB + 1)'(SETS)) begin
      slot_valid_nxt[free_slot] = 1'b1;
      slot_first_nxt[free_slot] = 1'b1;
      slot_set_nxt[free_slot]   = next_set_r[XB-1:0];
      slot_mask_nxt[free_slot]  = '0;
      next_set_nxt              = next_set_r + (XB + 1)'(1);
    end

    // Every set visited: let the last visits put their write-backs, then wait
    // for the acknowledgement of every entry the buffer holds at that point
    unique case (phase_r)
      PH_VISIT: begin
        if (next_set_r == (XB + 1)'(SETS) && slot_valid_r == '0) begin
          phase_nxt = PH_DRAIN;
          drain_nxt = DRAIN_W'(DRAIN);
        end
      end
      PH_DRAIN: begin
        if (drain_r != '0) begin
          drain_nxt = drain_r - DRAIN_W'(1);
        end else begin
          phase_nxt = PH_ACKS;
          owed_nxt  = i_wbb_valid;
        end
      end
      PH_ACKS: begin
        if (owed_r == '0) begin
          phase_nxt = PH_IDLE;
        end
      end
      default: phase_nxt = PH_IDLE;
    endcase

    if (i_start) begin
      phase_nxt      = PH_VISIT;
      cmd_nxt        = i_cmd;
      next_set_nxt   = '0;
      slot_valid_nxt = '0;
      slot_fly_nxt   = '0;
      slot_first_nxt = '0;
      age_nxt        = '0;
      owed_nxt       = '0;
      kept_nxt       = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PH_IDLE;
      cmd_r        <= '0;
      next_set_r   <= '0;
      slot_valid_r <= '0;
      slot_fly_r   <= '0;
      slot_first_r <= '0;
      slot_block_r <= '0;
      age_r        <= '0;
      drain_r      <= '0;
      owed_r       <= '0;
      kept_r       <= '0;
      for (int unsigned slot = 0; slot < WALK_SLOTS; slot++) begin
        slot_set_r[slot]  <= '0;
        slot_mask_r[slot] <= '0;
        slot_cool_r[slot] <= '0;
      end
    end else begin
      phase_r      <= phase_nxt;
      cmd_r        <= cmd_nxt;
      next_set_r   <= next_set_nxt;
      slot_valid_r <= slot_valid_nxt;
      slot_fly_r   <= slot_fly_nxt;
      slot_first_r <= slot_first_nxt;
      slot_block_r <= slot_block_nxt;
      age_r        <= age_nxt;
      drain_r      <= drain_nxt;
      owed_r       <= owed_nxt;
      kept_r       <= kept_nxt;
      slot_set_r   <= slot_set_nxt;
      slot_mask_r  <= slot_mask_nxt;
      slot_cool_r  <= slot_cool_nxt;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_cmd   = cmd_r;
  assign o_valid = offer;
  assign o_aged  = offer && (age_r >= i_age_limit);
  assign o_set   = slot_set_r[offer_slot];
  assign o_slot  = offer_slot;
  assign o_first = slot_first_r;
  assign o_mask  = slot_mask_r;
  assign o_done  = (phase_r == PH_IDLE);
  assign o_kept  = kept_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned MAX_VISITS = WAYS + 1;

  int unsigned visits[WALK_SLOTS];

  // Visits per slot
  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < WALK_SLOTS; slot++) begin
      if (!i_rst_n || i_start) begin
        visits[slot] <= 0;
      end else if (!slot_valid_r[slot] && slot_valid_nxt[slot]) begin
        visits[slot] <= 0;
      end else if (i_take && offer_slot == WALK_SLOT_W'(slot)) begin
        visits[slot] <= visits[slot] + 1;
      end
    end
  end

  for (genvar slot = 0; slot < WALK_SLOTS; slot++) begin : g_visit_checks
    a_visits_per_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) visits[slot] <= MAX_VISITS);
  end

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> offer);

  a_result_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res.valid |-> slot_fly_r[i_res.slot]);

  a_start_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_done);

  a_idle_slots_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PH_VISIT |-> slot_valid_r == '0 && slot_fly_r == '0);
`endif

endmodule
