// ============================================================================
// hly_ring_decide.sv : ring decision stage of both stash ports
// ============================================================================

module hly_ring_decide
  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_ring_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and enable edges
    input hly_ring_cfg_t [      RINGS-1:0] i_ring,
    input hly_rec_ring_t [STASH_PORTS-1:0] i_rec,
    input logic          [STASH_PORTS-1:0] i_en_stable,
    input logic          [STASH_PORTS-1:0] i_rec_rise,

    // Capture settings, trigger pulses and segment state
    input hly_cap_cfg_t  [RINGS-1:0] i_cap,
    input logic          [RINGS-1:0] i_cap_trigger,
    input hly_ring_seg_t [RINGS-1:0] i_seg,

    // Reserved pointers
    input hly_ring_ptr_t [      RINGS-1:0] i_ring_rsv,
    input logic          [      RINGS-1:0] i_ring_epoch,
    input hly_ring_ptr_t [STASH_PORTS-1:0] i_rec_rsv,

    // Window table and commit
    input hly_win_table_t               i_win_active,
    input hly_shadow_t                  i_win_shadow,
    input logic           [WINDOWS-1:0] i_win_changed,
    input logic                         i_commit_pending,

    // Space decisions
    input  logic           [STASH_PORTS-1:0] i_space_valid,
    input  hly_space_req_t [STASH_PORTS-1:0] i_space,
    output logic           [STASH_PORTS-1:0] o_space_ready,
    output hly_space_gnt_t [STASH_PORTS-1:0] o_space_gnt,

    // Granted decision
    output logic          [STASH_PORTS-1:0] o_port_grant,
    output port_t                           o_dec_port,
    output hly_ring_dec_t                   o_dec,
    output logic                            o_trig_burst,
    output logic                            o_end_burst,

    // Overwrite consumer moves
    output logic          [RINGS-1:0] o_ring_cons_set,
    output hly_ring_ptr_t [RINGS-1:0] o_ring_cons,

    // Error report
    output logic     o_err_valid,
    output hly_err_t o_err
);

  localparam int unsigned MB_OFF_W = PA_W - MB_W;

  hly_ring_route_t [STASH_PORTS-1:0][PORT_CHANNELS-1:0] route_r;
  hly_ring_route_t [STASH_PORTS-1:0][PORT_CHANNELS-1:0] route_nxt;
  hly_ring_dec_t                                        dec_r;
  hly_ring_dec_t                                        dec_nxt;
  port_t                                                dec_port_r;
  logic                                                 go;
  logic                                                 grant_r;
  logic            [STASH_PORTS-1:0]                    port_grant;
  logic                                                 handshake;

  logic                                                 err_valid_r;
  logic                                                 err_port_r;
  pa_t                                                  err_addr_r;

  // ==========================================================================
  // Route of each port and channel
  // ==========================================================================

  // Route table a cycle ahead
  logic [RINGS-1:0][MB_W:0] span_end;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      span_end[r] = {1'b0, i_ring[r].base} + (MB_W + 1)'(i_ring[r].size) - (MB_W + 1)'(1);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      for (int unsigned ch = 0; ch < PORT_CHANNELS; ch++) begin
        route_nxt[p][ch] = '0;
        for (int unsigned r = 0; r < RINGS; r++) begin
          if (!route_nxt[p][ch].found && i_ring[r].en && (i_ring[r].port == 1'(p))
              && i_ring[r].channel_map[ch]) begin
            route_nxt[p][ch].found   = 1'b1;
            route_nxt[p][ch].ring    = ring_t'(r);
            route_nxt[p][ch].policy  = i_ring[r].policy;
            route_nxt[p][ch].span_ok = (i_ring[r].size != '0) && !span_end[r][MB_W];
            route_nxt[p][ch].first   = i_ring[r].base;
            route_nxt[p][ch].last    = span_end[r][MB_W-1:0];
            route_nxt[p][ch].size    = i_ring[r].size;
            route_nxt[p][ch].log2_segs = i_cap[r].log2_segs;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_r <= '0;
    end else begin
      route_r <= route_nxt;
    end
  end

  // ==========================================================================
  // Port taken by the decision stage
  // ==========================================================================

  // Round robin over the ports with a request. The port whose decision is
  // granted in this cycle was the last one taken, so any other waiting port
  // goes first, also after a try that is not granted. With none waiting, the
  // granted port's request is decided again beside its grant and kept only
  // when the grant fails.
  logic           take_any;
  port_t          take_port;
  port_t          last_r;
  hly_space_req_t space;
  hly_rec_ring_t  rec;
  hly_ring_ptr_t  rec_rsv;

  always_comb begin
    take_any  = 1'b0;
    take_port = '0;
    for (int unsigned step = 1; step <= STASH_PORTS; step++) begin
      if (!take_any && i_space_valid[port_t'(last_r+port_t'(step))]) begin
        take_any  = 1'b1;
        take_port = port_t'(last_r + port_t'(step));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= port_t'(STASH_PORTS - 1);
    end else if (take_any) begin
      last_r <= take_port;
    end
  end

  assign space   = i_space[take_port];
  assign rec     = i_rec[take_port];
  assign rec_rsv = i_rec_rsv[take_port];

  // ==========================================================================
  // Ring window decode
  // ==========================================================================

  hly_ring_route_t route;
  hly_decode_t     dec_active_first;
  hly_decode_t     dec_active_last;
  hly_decode_t     dec_shadow_first;
  hly_decode_t     dec_shadow_last;
  logic            win_ok;
  logic            commit_hold;

  assign route = route_r[take_port][space.channel];

  hly_win_decode u_dec_active_first (
      .i_table(i_win_active),
      .i_pa   ({route.first, MB_OFF_W'(0)}),
      .o_dec  (dec_active_first)
  );

  hly_win_decode u_dec_active_last (
      .i_table(i_win_active),
      .i_pa   ({route.last, MB_OFF_W'(0)}),
      .o_dec  (dec_active_last)
  );

  hly_win_decode u_dec_shadow_first (
      .i_table(shadow_table(i_win_shadow)),
      .i_pa   ({route.first, MB_OFF_W'(0)}),
      .o_dec  (dec_shadow_first)
  );

  hly_win_decode u_dec_shadow_last (
      .i_table(shadow_table(i_win_shadow)),
      .i_pa   ({route.last, MB_OFF_W'(0)}),
      .o_dec  (dec_shadow_last)
  );

  assign win_ok = route.span_ok && dec_active_first.hit && dec_active_last.hit
                  && (dec_active_first.idx == dec_active_last.idx)
                  && dec_active_first.win.cacheable && (dec_active_first.win.mode == MODE_RING)
                  && (dec_active_first.win.ring == route.ring);

  assign commit_hold = i_commit_pending && (
      (dec_active_first.hit && i_win_changed[dec_active_first.idx]) ||
      (dec_active_last.hit && i_win_changed[dec_active_last.idx]) ||
      (dec_shadow_first.hit && i_win_changed[dec_shadow_first.idx]) ||
      (dec_shadow_last.hit && i_win_changed[dec_shadow_last.idx]));

  logic unused_decode;
  assign unused_decode = ^{
    dec_active_last.win, dec_active_last.pa, dec_shadow_first.win, dec_shadow_first.pa,
    dec_shadow_last.win, dec_shadow_last.pa
  };

  // ==========================================================================
  // Free space and placement
  // ==========================================================================

  logic                          capture;
  hly_ring_seg_t                 seg;
  hly_ring_ptr_t                 ring_rsv;
  hly_ring_ptr_t                 ring_cons;
  ring_off_t                     ring_off;
  logic          [PTR_OFF_W-1:0] ring_entries_sel;
  logic                          ring_fits;
  burst_lines_t                  ring_short;
  hly_ring_ptr_t                 ring_next;
  hly_ring_ptr_t                 ring_cons_next;
  logic                          rec_fits;
  hly_ring_ptr_t                 rec_next;

  assign capture   = (route.policy == POLICY_CAPTURE);
  assign seg       = i_seg[route.ring];
  assign ring_rsv  = i_ring_rsv[route.ring];
  assign ring_cons = i_ring[route.ring].cons;

  hly_ring_space u_space (
      .i_ring_size     (route.size),
      .i_capture       (capture),
      .i_log2_segs     (route.log2_segs),
      .i_seg_base      (seg.active_base),
      .i_ring_rsv      (ring_rsv),
      .i_ring_cons     (ring_cons),
      .i_lines         (space.lines),
      .o_ring_off      (ring_off),
      .o_ring_entries  (ring_entries_sel),
      .o_ring_fits     (ring_fits),
      .o_ring_short    (ring_short),
      .o_ring_next     (ring_next),
      .o_ring_cons_next(ring_cons_next),
      .i_rec_size      (rec.size),
      .i_rec_cons      (rec.cons),
      .i_rec_rsv       (rec_rsv),
      .o_rec_fits      (rec_fits),
      .o_rec_next      (rec_next)
  );

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The taken request is decided in one cycle and granted in the next. The
  // ports own disjoint rings and record rings, so a grant of one port never
  // changes what the other port's decision in the same cycle reads.
  //
  // A capture ring is always stored. Its trigger state and post-trigger count
  // change only at its own grants, which never fall between its decision and
  // grant, and a trigger pulse in the grant cycle still arms the grant.
  logic takes_all;
  logic cap_reach;

  assign takes_all = (route.policy == POLICY_OVERWRITE) || capture;
  assign cap_reach = ({1'b0, seg.need} <= (RING_OFF_W + 1)'(space.lines));

  always_comb begin
    dec_nxt              = '0;
    go                   = 1'b0;
    dec_nxt.gnt.drop     = DROP_NONE;
    dec_nxt.gnt.rec_la   = {rec.base, (LA_W - MB_W)'(0)} + la_t'(rec_rsv.off);
    dec_nxt.gnt.rec_part = rec.part;
    dec_nxt.rec_next     = rec_next;
    dec_nxt.cons_used    = ring_cons;
    dec_nxt.cons_next    = ring_cons_next;
    dec_nxt.prod_next    = ring_next;
    dec_nxt.lost_lines   = space.lines;
    dec_nxt.lines        = space.lines;
    dec_nxt.err_mb       = route.first;
    dec_nxt.err_off      = ring_off;

    if (take_any && i_en_stable[take_port] && rec.en && rec_fits) begin
      if (!space.store) begin
        go = 1'b1;
      end else if (!route.found) begin
        go               = 1'b1;
        dec_nxt.gnt.drop = DROP_NO_RING;
      end else if (!commit_hold) begin
        dec_nxt.gnt.ring    = route.ring;
        dec_nxt.gnt.entries = ring_entries_sel;
        if (!win_ok) begin
          go               = 1'b1;
          dec_nxt.gnt.drop = DROP_NO_WIN;
          dec_nxt.nowin    = 1'b1;
        end else if (ring_fits || takes_all) begin
          go                  = 1'b1;
          dec_nxt.stored      = 1'b1;
          dec_nxt.gnt.epoch   = i_ring_epoch[route.ring];
          dec_nxt.gnt.win     = dec_active_first.idx;
          dec_nxt.gnt.iso     = dec_active_first.win.iso;
          dec_nxt.gnt.nt      = dec_active_first.win.nt;
          dec_nxt.gnt.part    = dec_active_first.win.part;
          dec_nxt.gnt.off     = ring_off;
          dec_nxt.gnt.ring_la = dec_active_first.pa[PA_W-1:LINE_OFF_W];
          dec_nxt.cons_check  = !ring_fits && !capture;
          dec_nxt.overwrite   = !ring_fits && !capture;
          dec_nxt.lost        = !ring_fits && !capture;
          dec_nxt.lost_lines  = ring_short;
          if (capture) begin
            dec_nxt.gnt.seg      = seg.active;
            dec_nxt.gnt.seg_base = seg.active_base;
            dec_nxt.cap          = 1'b1;
            dec_nxt.cap_armed    = (seg.state == CAP_ARMED) || i_cap_trigger[route.ring];
            dec_nxt.cap_post     = (seg.state == CAP_POST);
            dec_nxt.cap_reach    = cap_reach;
          end
        end else if (route.policy != POLICY_BACKPRESSURE) begin
          go                 = 1'b1;
          dec_nxt.gnt.drop   = DROP_FULL;
          dec_nxt.cons_check = 1'b1;
          dec_nxt.lost       = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  // Decide stale grants again
  logic cons_moved;

  assign cons_moved = (i_ring[dec_r.gnt.ring].cons != dec_r.cons_used);

  // Trigger and end burst flags from the capture state at the grant
  logic trig_burst;
  logic end_burst;

  assign trig_burst = dec_r.cap && (dec_r.cap_armed || i_cap_trigger[dec_r.gnt.ring]);
  assign end_burst  = dec_r.cap && dec_r.cap_reach && (trig_burst || dec_r.cap_post);

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      o_space_ready[p] = grant_r && (dec_port_r == port_t'(p)) && i_en_stable[p]
          && !(dec_r.cons_check && cons_moved);
      o_space_gnt[p] = dec_r.gnt;
      o_space_gnt[p].trig_burst = trig_burst;
      o_space_gnt[p].end_burst = end_burst;
    end
  end

  assign port_grant = i_space_valid & o_space_ready;
  assign handshake  = (port_grant != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= 1'b0;
    end else begin
      grant_r <= go && !port_grant[take_port];
    end
  end

  always_ff @(posedge i_clk) begin
    dec_r      <= dec_nxt;
    dec_port_r <= take_port;
  end

  assign o_port_grant = port_grant;
  assign o_dec_port   = dec_port_r;
  assign o_dec        = dec_r;
  assign o_trig_burst = trig_burst;
  assign o_end_burst  = end_burst;

  // ==========================================================================
  // Overwrite consumer moves
  // ==========================================================================

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      o_ring_cons_set[r] = handshake && dec_r.overwrite && (dec_r.gnt.ring == ring_t'(r));
      o_ring_cons[r]     = dec_r.cons_next;
    end
  end

  // ==========================================================================
  // Errors
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= handshake && dec_r.nowin;
    end
    err_port_r <= (dec_port_r != '0);
    err_addr_r <= {dec_r.err_mb, MB_OFF_W'(0)} + pa_t'({dec_r.err_off, LINE_OFF_W'(0)});
  end

  assign o_err_valid = err_valid_r;
  assign o_err = '{
          cause: ERR_STASH_NOWIN,
          src: err_port_r ? ERR_SRC_W'(ERR_SRC_STASH1) : ERR_SRC_W'(ERR_SRC_STASH),
          addr: err_addr_r
      };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic ring_grant;

  assign ring_grant = handshake && dec_r.stored;

  a_store_stays_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_grant |-> i_win_active[dec_r.gnt.win].en && i_win_active[dec_r.gnt.win].cacheable);

  a_overwrite_on_policy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ring_cons_set != '0) |-> i_ring[dec_r.gnt.ring].policy == POLICY_OVERWRITE);

  a_grant_to_own_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_grant |-> i_ring[dec_r.gnt.ring].port == 1'(dec_port_r));

  a_granted_port_taken_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_r |-> last_r == dec_port_r);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_grant));

  // Record slot of each grant, counted apart from the reserved pointer
  ring_off_t [STASH_PORTS-1:0] rec_slot_r;
  ring_off_t [STASH_PORTS-1:0] rec_slot_step;

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_slot_step[p] = rec_slot_r[p] + ring_off_t'(1);
      if (rec_slot_step[p] == ring_entries(i_rec[p].size)) begin
        rec_slot_step[p] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      if (!i_rst_n || i_rec_rise[p]) begin
        rec_slot_r[p] <= '0;
      end else if (port_grant[p]) begin
        rec_slot_r[p] <= rec_slot_step[p];
      end
    end
  end

  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_port_check
    localparam int unsigned OTHER = (p + 1) % STASH_PORTS;

    a_space_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_space_valid[p] && !o_space_ready[p] ##1 $past(i_rst_n) |->
        i_space_valid[p] && $stable(i_space[p]));

    a_ready_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_space_ready[p] |-> i_space_valid[p]);

    a_grant_needs_record_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_grant[p] |-> i_rec[p].en);

    // Decision stage order between the ports
    a_grant_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && o_space_ready[p]
        |-> $past(go && take_port == port_t'(p) && !port_grant[p]));

    a_grant_not_twice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_grant[p] ##1 $past(i_rst_n) |-> !port_grant[p]);

    a_other_port_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_any && take_port == port_t'(OTHER) && i_space_valid[p] && !o_space_ready[p]
        ##1 $past(i_rst_n) |-> take_any && take_port == port_t'(p));

    // Records of each port in its own slot order
    a_record_slot_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_grant[p] |-> o_space_gnt[p].rec_la
                          == {i_rec[p].base, (LA_W - MB_W)'(0)} + la_t'(rec_slot_r[p]));
  end
`endif

endmodule
