// ============================================================================
// hly_ring_seg.sv : capture segments and trigger state of each ring
// ============================================================================

module hly_ring_seg
  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_ring_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and enable edges
    input hly_ring_cfg_t [RINGS-1:0] i_ring,
    input hly_cap_cfg_t  [RINGS-1:0] i_cap,
    input logic          [RINGS-1:0] i_ring_rise,

    // Register unit
    input  logic            [RINGS-1:0] i_cap_trigger,
    input  seg_mask_t       [RINGS-1:0] i_cap_free,
    output hly_cap_status_t [RINGS-1:0] o_cap_status,
    output logic            [RINGS-1:0] o_cap_lock,

    // Granted decision
    input logic          [STASH_PORTS-1:0] i_port_grant,
    input hly_ring_dec_t                   i_dec,
    input logic                            i_trig_burst,
    input logic                            i_end_burst,

    // Retirements that move the producer pointer
    input logic        [STASH_PORTS-1:0] i_retire_moved,
    input hly_retire_t [STASH_PORTS-1:0] i_retire,

    // State read by the decision stage
    output hly_ring_seg_t [RINGS-1:0] o_seg
);

  // ==========================================================================
  // State
  // ==========================================================================

  hly_cap_state_e [RINGS-1:0] state_r;
  hly_cap_state_e [RINGS-1:0] state_nxt;
  seg_t           [RINGS-1:0] active_r;
  seg_t           [RINGS-1:0] active_nxt;
  seg_t           [RINGS-1:0] reserved_r;
  seg_t           [RINGS-1:0] reserved_nxt;
  seg_t           [RINGS-1:0] closing_r;
  seg_t           [RINGS-1:0] closing_nxt;
  seg_mask_t      [RINGS-1:0] locked_r;
  seg_mask_t      [RINGS-1:0] locked_nxt;
  ring_off_t      [RINGS-1:0] active_base_r;
  ring_off_t      [RINGS-1:0] active_base_nxt;
  ring_off_t      [RINGS-1:0] reserved_base_r;
  ring_off_t      [RINGS-1:0] reserved_base_nxt;
  ring_off_t      [RINGS-1:0] need_r;
  ring_off_t      [RINGS-1:0] need_nxt;
  logic           [RINGS-1:0] lock_r;
  logic           [RINGS-1:0] lock_nxt;

  // Free segment that a trigger would reserve
  seg_t           [RINGS-1:0] cand_r;
  seg_t           [RINGS-1:0] cand_nxt;
  ring_off_t      [RINGS-1:0] cand_base_r;
  ring_off_t      [RINGS-1:0] cand_base_nxt;

  logic                       handshake;
  logic                       cap_grant;

  assign handshake = (i_port_grant != '0);
  assign cap_grant = handshake && i_dec.cap;

  // ==========================================================================
  // Segment to reserve
  // ==========================================================================

  // Registered a cycle ahead of the trigger pulse. Between the register unit's
  // check in cycle T and the pulse in T+1 no segment is locked, freed or made
  // active, so the candidate of cycle T is the one the pulse takes.
  seg_mask_t [RINGS-1:0] free_mask;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      seg_t seg;

      free_mask[r] = cap_segs(i_cap[r].log2_segs) & ~locked_r[r] & ~(seg_mask_t'(1) << active_r[r]);
      if (state_r[r] == CAP_CLOSING) begin
        free_mask[r][closing_r[r]] = 1'b0;
      end
      if (state_r[r] == CAP_ARMED || state_r[r] == CAP_POST) begin
        free_mask[r][reserved_r[r]] = 1'b0;
      end

      // The search wraps at SEGS, which every segment count divides, so it
      // meets the ring's own segments in the order of a wrap at the count
      cand_nxt[r] = active_r[r];
      for (int unsigned step = SEGS - 1; step >= 1; step--) begin
        seg = active_r[r] + seg_t'(step);
        if (free_mask[r][seg]) begin
          cand_nxt[r] = seg;
        end
      end
      cand_base_nxt[r] = seg_base_of(cand_nxt[r], i_ring[r].size, i_cap[r].log2_segs);
    end
  end

  // ==========================================================================
  // Trigger, grants, retirements, frees and enable edges
  // ==========================================================================

  always_comb begin
    state_nxt         = state_r;
    active_nxt        = active_r;
    reserved_nxt      = reserved_r;
    closing_nxt       = closing_r;
    active_base_nxt   = active_base_r;
    reserved_base_nxt = reserved_base_r;
    lock_nxt          = '0;

    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_off_t left;

      // Trigger accepted by the register unit
      if (i_cap_trigger[r]) begin
        state_nxt[r]         = CAP_ARMED;
        reserved_nxt[r]      = cand_r[r];
        reserved_base_nxt[r] = cand_base_r[r];
      end

      // Grant, which the pulse of the same cycle arms
      left = need_r[r];
      if (cap_grant && (i_dec.gnt.ring == ring_t'(r))) begin
        if (i_end_burst) begin
          state_nxt[r]         = CAP_CLOSING;
          closing_nxt[r]       = active_r[r];
          active_nxt[r]        = reserved_nxt[r];
          active_base_nxt[r]   = reserved_base_nxt[r];
          reserved_nxt[r]      = '0;
          reserved_base_nxt[r] = '0;
        end else if (i_trig_burst || state_r[r] == CAP_POST) begin
          state_nxt[r] = CAP_POST;
          left         = need_r[r] - ring_off_t'(i_dec.lines);
        end
      end

      // End burst retired
      locked_nxt[r] = locked_r[r] & ~i_cap_free[r];
      for (int unsigned p = 0; p < STASH_PORTS; p++) begin
        if (i_retire_moved[p] && i_retire[p].end_burst && (i_retire[p].ring == ring_t'(r))) begin
          state_nxt[r]                = CAP_IDLE;
          locked_nxt[r][closing_r[r]] = 1'b1;
          closing_nxt[r]              = '0;
          lock_nxt[r]                 = 1'b1;
        end
      end

      // Enable edge
      if (i_ring_rise[r]) begin
        state_nxt[r]         = CAP_IDLE;
        active_nxt[r]        = '0;
        reserved_nxt[r]      = '0;
        closing_nxt[r]       = '0;
        locked_nxt[r]        = '0;
        active_base_nxt[r]   = '0;
        reserved_base_nxt[r] = '0;
        lock_nxt[r]          = 1'b0;
      end

      need_nxt[r] = (state_nxt[r] == CAP_POST) ? left : i_cap[r].post;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= '{default: CAP_IDLE};
      active_r        <= '0;
      reserved_r      <= '0;
      closing_r       <= '0;
      locked_r        <= '0;
      active_base_r   <= '0;
      reserved_base_r <= '0;
      need_r          <= '0;
      lock_r          <= '0;
      cand_r          <= '0;
      cand_base_r     <= '0;
    end else begin
      state_r         <= state_nxt;
      active_r        <= active_nxt;
      reserved_r      <= reserved_nxt;
      closing_r       <= closing_nxt;
      locked_r        <= locked_nxt;
      active_base_r   <= active_base_nxt;
      reserved_base_r <= reserved_base_nxt;
      need_r          <= need_nxt;
      lock_r          <= lock_nxt;
      cand_r          <= cand_nxt;
      cand_base_r     <= cand_base_nxt;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      o_seg[r].state           = state_r[r];
      o_seg[r].active          = active_r[r];
      o_seg[r].active_base     = active_base_r[r];
      o_seg[r].need            = need_r[r];
      o_cap_status[r].state    = state_r[r];
      o_cap_status[r].active   = active_r[r];
      o_cap_status[r].reserved = reserved_r[r];
      o_cap_status[r].closing  = closing_r[r];
      o_cap_status[r].locked   = locked_r[r];
    end
  end

  assign o_cap_lock = lock_r;

  logic unused_dec;
  assign unused_dec = ^{
    i_dec.gnt.drop, i_dec.gnt.epoch, i_dec.gnt.win, i_dec.gnt.iso, i_dec.gnt.nt, i_dec.gnt.part,
    i_dec.gnt.ring_la, i_dec.gnt.rec_la, i_dec.gnt.rec_part, i_dec.gnt.trig_burst,
    i_dec.gnt.end_burst, i_dec.stored, i_dec.cons_check, i_dec.overwrite, i_dec.lost,
    i_dec.lost_lines, i_dec.cons_used, i_dec.cons_next, i_dec.prod_next, i_dec.rec_next,
    i_dec.nowin, i_dec.err_mb, i_dec.err_off, i_dec.cap_armed, i_dec.cap_post, i_dec.cap_reach,
    i_retire[0].stored, i_retire[0].epoch, i_retire[0].win, i_retire[0].lines, i_retire[0].seg,
    i_retire[STASH_PORTS-1].stored, i_retire[STASH_PORTS-1].epoch, i_retire[STASH_PORTS-1].win,
    i_retire[STASH_PORTS-1].lines, i_retire[STASH_PORTS-1].seg
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic ring_grant;

  assign ring_grant = handshake && i_dec.stored;

  // Order of the trigger states: idle, armed, post, closing and idle again. A
  // pulse that arms the grant of its own cycle passes over armed, and a trigger
  // burst that is also the end burst passes over post.
  function automatic logic state_step_ok(hly_cap_state_e from, hly_cap_state_e to);
    return (to == from) || (to > from) || (from == CAP_CLOSING && to == CAP_IDLE);
  endfunction

  for (genvar r = 0; r < RINGS; r++) begin : g_ring_check
    logic open_trigger;
    logic ring_cap_grant;

    assign open_trigger   = (state_r[r] == CAP_ARMED) || (state_r[r] == CAP_POST);
    assign ring_cap_grant = cap_grant && (i_dec.gnt.ring == ring_t'(r));

    a_state_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_ring_rise[r] |-> state_step_ok(state_r[r], state_nxt[r]));

    // One closing segment at most
    a_trigger_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cap_trigger[r] |-> state_r[r] == CAP_IDLE);

    a_end_of_open_trigger :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_cap_grant && i_end_burst |-> open_trigger || i_cap_trigger[r]);

    a_closing_only_while_closing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[r] != CAP_CLOSING |-> closing_r[r] == '0);

    a_reserved_only_while_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_trigger |-> reserved_r[r] == '0);

    // Locked segments
    a_locked_not_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !locked_r[r][active_r[r]]);

    a_locked_not_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_trigger |-> !locked_r[r][reserved_r[r]] && reserved_r[r] != active_r[r]);

    a_locked_not_closing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[r] == CAP_CLOSING |-> !locked_r[r][closing_r[r]] && closing_r[r] != active_r[r]);

    a_locked_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_cap_grant |-> !locked_r[r][i_dec.gnt.seg] && i_dec.gnt.seg == active_r[r]);

    a_reserved_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cap_trigger[r] |-> free_mask[r][cand_r[r]]);

    a_lock_from_closing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lock_nxt[r] |-> state_r[r] == CAP_CLOSING);

    a_segments_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ring[r].en && i_ring[r].policy == POLICY_CAPTURE
        |-> i_cap[r].log2_segs >= log2_segs_t'(LOG2_SEGS_MIN)
            && i_cap[r].log2_segs <= log2_segs_t'(LOG2_SEGS_MAX));
  end

  // Line range of a grant inside its segment
  ring_off_t seg_lines;
  ring_off_t seg_base;
  ring_off_t seg_step;

  assign seg_lines = ring_off_t'({i_ring[i_dec.gnt.ring].size, {LINES_MB_W{1'b0}}})
      >> i_cap[i_dec.gnt.ring].log2_segs;
  assign seg_base = seg_base_of(i_dec.gnt.seg, i_ring[i_dec.gnt.ring].size,
                                i_cap[i_dec.gnt.ring].log2_segs);
  assign seg_step = i_dec.gnt.off - i_dec.gnt.seg_base;

  a_grant_in_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_grant |-> i_dec.gnt.entries == seg_lines && i_dec.gnt.seg_base == seg_base
                    && i_dec.gnt.off >= i_dec.gnt.seg_base && seg_step < seg_lines);

  a_whole_ring_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_grant && !i_dec.cap |-> i_dec.gnt.seg == '0 && i_dec.gnt.seg_base == '0
                                   && !i_trig_burst && !i_end_burst
                                   && i_dec.gnt.off < i_dec.gnt.entries);
`endif

endmodule
