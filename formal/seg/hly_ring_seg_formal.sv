// ============================================================================
// hly_ring_seg_formal.sv : proof wrapper for the capture segment state
// ============================================================================

module hly_ring_seg_formal
  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_ring_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register unit
    input hly_ring_cfg_t [      RINGS-1:0] i_ring,
    input hly_rec_ring_t [STASH_PORTS-1:0] i_rec,
    input hly_cap_cfg_t  [      RINGS-1:0] i_cap,
    input logic          [      RINGS-1:0] i_cap_trigger,
    input seg_mask_t     [      RINGS-1:0] i_cap_free,

    // Decision stage
    input logic          [      RINGS-1:0] i_decide,
    input logic          [STASH_PORTS-1:0] i_port_grant,
    input hly_ring_dec_t                   i_dec,
    input logic                            i_trig_burst,
    input logic                            i_end_burst,

    // Retirements
    input logic        [STASH_PORTS-1:0] i_retire_moved,
    input hly_retire_t [STASH_PORTS-1:0] i_retire
);

  logic            [      RINGS-1:0] ring_rise;
  logic            [STASH_PORTS-1:0] rec_rise;
  logic            [STASH_PORTS-1:0] en_stable;
  hly_cap_status_t [      RINGS-1:0] cap_status;
  logic            [      RINGS-1:0] cap_lock;
  hly_ring_seg_t   [      RINGS-1:0] seg;

  hly_ring_edge u_edge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ring     (i_ring),
      .i_rec      (i_rec),
      .o_ring_rise(ring_rise),
      .o_rec_rise (rec_rise),
      .o_en_stable(en_stable)
  );

  hly_ring_seg u_seg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ring        (i_ring),
      .i_cap         (i_cap),
      .i_ring_rise   (ring_rise),
      .i_cap_trigger (i_cap_trigger),
      .i_cap_free    (i_cap_free),
      .o_cap_status  (cap_status),
      .o_cap_lock    (cap_lock),
      .i_port_grant  (i_port_grant),
      .i_dec         (i_dec),
      .i_trig_burst  (i_trig_burst),
      .i_end_burst   (i_end_burst),
      .i_retire_moved(i_retire_moved),
      .i_retire      (i_retire),
      .o_seg         (seg)
  );

  // ==========================================================================
  // Model of the decision stage and of the end bursts in flight
  // ==========================================================================

  logic                   started_r = 1'b0;
  logic       [RINGS-1:0] en_r;
  log2_segs_t [RINGS-1:0] log2_segs_r;
  logic       [RINGS-1:0] dec_valid_r;
  seg_t       [RINGS-1:0] dec_seg_r;
  logic       [RINGS-1:0] dec_armed_r;
  logic       [RINGS-1:0] dec_post_r;
  logic       [RINGS-1:0] end_open_r;
  logic       [RINGS-1:0] trigger_ok_r;
  logic                   handshake;
  logic                   cap_grant;
  logic       [RINGS-1:0] ring_cap_grant;
  logic       [RINGS-1:0] end_retire;
  logic       [RINGS-1:0] free_other;

  assign handshake = (i_port_grant != '0);
  assign cap_grant = handshake && i_dec.cap;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_cap_grant[r] = cap_grant && (i_dec.gnt.ring == ring_t'(r));
      end_retire[r] = 1'b0;
      for (int unsigned p = 0; p < STASH_PORTS; p++) begin
        if (i_retire_moved[p] && i_retire[p].end_burst && (i_retire[p].ring == ring_t'(r))) begin
          end_retire[r] = 1'b1;
        end
      end

      // Segment other than the active one that the register unit sees free
      free_other[r] = 1'b0;
      for (int unsigned s = 0; s < SEGS; s++) begin
        if ((s < (1 << i_cap[r].log2_segs)) && (seg_t'(s) != cap_status[r].active)
            && !cap_status[r].locked[s]) begin
          free_other[r] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    for (int unsigned r = 0; r < RINGS; r++) begin
      en_r[r]        <= i_ring[r].en;
      log2_segs_r[r] <= i_cap[r].log2_segs;
      dec_seg_r[r]   <= seg[r].active;
      dec_armed_r[r] <= (seg[r].state == CAP_ARMED) || i_cap_trigger[r];
      dec_post_r[r]  <= (seg[r].state == CAP_POST);
    end
    if (!i_rst_n) begin
      dec_valid_r  <= '0;
      end_open_r   <= '0;
      trigger_ok_r <= '0;
    end else begin
      for (int unsigned r = 0; r < RINGS; r++) begin
        dec_valid_r[r] <= i_decide[r] && i_ring[r].en && !ring_rise[r] && !ring_cap_grant[r];
        trigger_ok_r[r] <= i_ring[r].en && !ring_rise[r] && (i_ring[r].policy == POLICY_CAPTURE)
            && (cap_status[r].state == CAP_IDLE) && free_other[r] && !i_cap_trigger[r];
        if (ring_rise[r]) begin
          end_open_r[r] <= 1'b0;
        end else if (ring_cap_grant[r] && i_end_burst) begin
          end_open_r[r] <= 1'b1;
        end else if (end_retire[r]) begin
          end_open_r[r] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

`ifdef FORMAL
  always_comb begin
    // Reset in the first cycle only
    assume (i_rst_n == started_r);

    for (int unsigned r = 0; r < RINGS; r++) begin
      // Settings
      assume (i_cap[r].log2_segs >= log2_segs_t'(LOG2_SEGS_MIN));
      assume (i_cap[r].log2_segs <= log2_segs_t'(LOG2_SEGS_MAX));
      if (started_r && en_r[r]) begin
        assume (i_cap[r].log2_segs == log2_segs_r[r]);
      end

      // Accepted trigger writes
      if (i_cap_trigger[r]) begin
        assume (trigger_ok_r[r]);
      end

      // Grants of a capture ring
      if (ring_cap_grant[r]) begin
        assume (dec_valid_r[r] && i_ring[r].en && !ring_rise[r]);
        assume (i_dec.gnt.seg == dec_seg_r[r]);
        assume (i_trig_burst == (dec_armed_r[r] || i_cap_trigger[r]));
        assume (!i_end_burst || i_trig_burst || dec_post_r[r]);
      end

      // End burst retirements that move the producer
      if (end_retire[r]) begin
        assume (end_open_r[r]);
      end
    end

    assume ((i_port_grant & (i_port_grant - 1'b1)) == '0);
    if (cap_grant) begin
      assume (int'(i_dec.gnt.ring) < RINGS);
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      if (i_retire_moved[p] && i_retire[p].end_burst) begin
        assume (int'(i_retire[p].ring) < RINGS);
      end
    end
    if (i_retire_moved[0] && i_retire_moved[STASH_PORTS-1]) begin
      assume (i_retire[0].ring != i_retire[STASH_PORTS-1].ring);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  function automatic logic state_step_ok(hly_cap_state_e from, hly_cap_state_e to);
    return (to == from) || (to > from) || (from == CAP_CLOSING && to == CAP_IDLE);
  endfunction

`ifdef FORMAL
  for (genvar r = 0; r < RINGS; r++) begin : g_ring
    hly_cap_state_e state;
    seg_t           active;
    seg_t           reserved;
    seg_t           closing;
    seg_mask_t      locked;
    logic           open_trigger;

    assign state        = u_seg.state_r[r];
    assign active       = u_seg.active_r[r];
    assign reserved     = u_seg.reserved_r[r];
    assign closing      = u_seg.closing_r[r];
    assign locked       = u_seg.locked_r[r];
    assign open_trigger = (state == CAP_ARMED) || (state == CAP_POST);

    always_comb begin
      if (i_rst_n) begin
        // Module assertions
        p_state_order : assert (ring_rise[r] || state_step_ok(state, u_seg.state_nxt[r]));
        p_trigger_when_idle : assert (!i_cap_trigger[r] || state == CAP_IDLE);
        p_end_of_open_trigger :
        assert (!(ring_cap_grant[r] && i_end_burst) || open_trigger || i_cap_trigger[r]);
        p_closing_only_while_closing : assert (state == CAP_CLOSING || closing == '0);
        p_reserved_only_while_open : assert (open_trigger || reserved == '0);
        p_locked_not_active : assert (!locked[active]);
        p_locked_not_reserved : assert (!open_trigger || (!locked[reserved] && reserved != active));
        p_locked_not_closing :
        assert (state != CAP_CLOSING || (!locked[closing] && closing != active));
        p_locked_not_written :
        assert (!ring_cap_grant[r] || (!locked[i_dec.gnt.seg] && i_dec.gnt.seg == active));
        p_reserved_free : assert (!i_cap_trigger[r] || u_seg.free_mask[r][u_seg.cand_r[r]]);
        p_lock_from_closing : assert (!u_seg.lock_nxt[r] || state == CAP_CLOSING);

        // Model against the segment state
        p_end_open : assert (end_open_r[r] == (state == CAP_CLOSING));
        p_dec_seg : assert (!dec_valid_r[r] || dec_seg_r[r] == active);
        p_dec_armed : assert (!dec_valid_r[r] || !dec_armed_r[r] || state == CAP_ARMED);
        p_dec_post : assert (!dec_valid_r[r] || !dec_post_r[r] || state == CAP_POST);
        p_dec_quiet :
        assert (!dec_valid_r[r] || dec_armed_r[r] || dec_post_r[r] || state == CAP_IDLE
                || state == CAP_CLOSING);
      end
    end
  end
`endif

  // ==========================================================================
  // Reach
  // ==========================================================================

  logic all_locked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_locked_r <= 1'b0;
    end else if (i_ring[0].en && cap_status[0].state == CAP_IDLE && !free_other[0]) begin
      all_locked_r <= 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      c_lock : cover (u_seg.lock_nxt[0]);
      c_second_lock : cover (u_seg.lock_nxt[0] && u_seg.locked_r[0] != '0);
      c_trigger_is_end : cover (ring_cap_grant[0] && i_cap_trigger[0] && i_end_burst);
      c_refused_for_locks :
      cover (i_ring[0].en && cap_status[0].state == CAP_IDLE && u_seg.locked_r[0] != '0
             && !free_other[0]);
      c_trigger_after_free : cover (i_cap_trigger[0] && all_locked_r);
      c_both_closing :
      cover (cap_status[0].state == CAP_CLOSING && cap_status[1].state == CAP_CLOSING);
      c_closed_by_enable : cover (ring_rise[0] && cap_status[0].state == CAP_POST);
    end
  end
`endif

  logic unused_seg;
  assign unused_seg = ^{rec_rise, en_stable, cap_lock};

endmodule
