// ============================================================================
// hly_ring_mgr.sv : ring and record ring pointers, space decision
// ============================================================================

module hly_ring_mgr
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned INFLIGHT = STASH_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring settings and pointers
    input  hly_ring_cfg_t [RINGS-1:0]              i_ring,
    output hly_ring_ptr_t [RINGS-1:0]              o_ring_prod,
    output logic          [RINGS-1:0]              o_ring_cons_set,
    output hly_ring_ptr_t [RINGS-1:0]              o_ring_cons,
    output logic          [RINGS-1:0]              o_ring_inflight,
    input  logic                                   i_snapshot,
    output logic          [RINGS-1:0][COUNT_W-1:0] o_ring_loss,

    // Record rings, one per stash port
    input  hly_rec_ring_t [STASH_PORTS-1:0] i_rec,
    output hly_ring_ptr_t [STASH_PORTS-1:0] o_rec_prod,

    // Window table and commit
    input  hly_win_table_t               i_win_active,
    input  hly_shadow_t                  i_win_shadow,
    input  logic           [WINDOWS-1:0] i_win_changed,
    input  logic                         i_commit_pending,
    output logic           [WINDOWS-1:0] o_win_busy,

    // Space decisions
    input  logic           [STASH_PORTS-1:0] i_space_valid,
    input  hly_space_req_t [STASH_PORTS-1:0] i_space,
    output logic           [STASH_PORTS-1:0] o_space_ready,
    output hly_space_gnt_t [STASH_PORTS-1:0] o_space_gnt,

    // Burst retirements
    input logic        [STASH_PORTS-1:0] i_retire_valid,
    input hly_retire_t [STASH_PORTS-1:0] i_retire,

    // Error report
    output logic     o_err_valid,
    output hly_err_t o_err
);

  localparam int unsigned CNT_W = $clog2(INFLIGHT + 1);
  localparam int unsigned WIN_CNT_W = $clog2(STASH_PORTS * INFLIGHT + 1);
  localparam int unsigned PORT_W = (STASH_PORTS > 1) ? $clog2(STASH_PORTS) : 1;
  localparam int unsigned MB_OFF_W = PA_W - MB_W;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [WIN_CNT_W-1:0] win_cnt_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [PTR_OFF_W:0] wide_t;

  // Channel route
  typedef struct packed {
    logic                   found;
    ring_t                  ring;
    hly_policy_e            policy;
    logic                   span_ok;
    mb_t                    first;
    mb_t                    last;
    logic [RING_SIZE_W-1:0] size;
  } route_t;

  // Registered decision
  typedef struct packed {
    hly_space_gnt_t gnt;
    logic           stored;
    logic           cons_check;
    logic           overwrite;
    logic           lost;
    burst_lines_t   lost_lines;
    hly_ring_ptr_t  cons_used;
    hly_ring_ptr_t  cons_next;
    hly_ring_ptr_t  prod_next;
    hly_ring_ptr_t  rec_next;
    logic           nowin;
    mb_t            err_mb;
    ring_off_t      err_off;
  } decision_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // Ring pointers and counts
  hly_ring_ptr_t [      RINGS-1:0]                    rsv_r;
  hly_ring_ptr_t [      RINGS-1:0]                    rsv_nxt;
  hly_ring_ptr_t [      RINGS-1:0]                    vis_r;
  hly_ring_ptr_t [      RINGS-1:0]                    vis_nxt;
  logic          [      RINGS-1:0]                    epoch_r;
  logic          [      RINGS-1:0]                    en_r;
  cnt_t          [      RINGS-1:0]                    inflight_r;
  cnt_t          [      RINGS-1:0]                    inflight_nxt;
  cnt_t          [      RINGS-1:0]                    stale_r;
  cnt_t          [      RINGS-1:0]                    stale_nxt;
  logic          [      RINGS-1:0][      COUNT_W-1:0] loss_r;
  logic          [      RINGS-1:0][      COUNT_W-1:0] loss_nxt;
  logic          [      RINGS-1:0][      COUNT_W-1:0] snap_r;

  // Record ring pointers and counts
  hly_ring_ptr_t [STASH_PORTS-1:0]                    rec_rsv_r;
  hly_ring_ptr_t [STASH_PORTS-1:0]                    rec_rsv_nxt;
  hly_ring_ptr_t [STASH_PORTS-1:0]                    rec_vis_r;
  hly_ring_ptr_t [STASH_PORTS-1:0]                    rec_vis_nxt;
  logic          [STASH_PORTS-1:0]                    rec_en_r;
  cnt_t          [STASH_PORTS-1:0]                    rec_inflight_r;
  cnt_t          [STASH_PORTS-1:0]                    rec_inflight_nxt;
  cnt_t          [STASH_PORTS-1:0]                    rec_stale_r;
  cnt_t          [STASH_PORTS-1:0]                    rec_stale_nxt;

  // Window counts
  win_cnt_t      [    WINDOWS-1:0]                    win_cnt_r;
  win_cnt_t      [    WINDOWS-1:0]                    win_cnt_nxt;

  // Space decision
  route_t        [STASH_PORTS-1:0][PORT_CHANNELS-1:0] route_r;
  route_t        [STASH_PORTS-1:0][PORT_CHANNELS-1:0] route_nxt;
  decision_t                                          dec_r;
  decision_t                                          dec_nxt;
  port_t                                              dec_port_r;
  logic                                               go;
  logic                                               grant_r;

  // Loss, a cycle after grant
  logic                                               loss_add_r;
  ring_t                                              loss_ring_r;
  burst_lines_t                                       loss_lines_r;

  // Error log
  logic                                               err_valid_r;
  logic                                               err_port_r;
  pa_t                                                err_addr_r;

  // ==========================================================================
  // Enable edges
  // ==========================================================================

  // Grants wait out any enable change, so no decision mixes settings from both sides
  // of an enable edge.
  logic          [      RINGS-1:0]                    ring_en;
  logic          [      RINGS-1:0]                    ring_rise;
  logic          [STASH_PORTS-1:0]                    rec_en;
  logic          [STASH_PORTS-1:0]                    rec_rise;
  logic          [STASH_PORTS-1:0]                    en_stable;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_en[r] = i_ring[r].en;
    end
    // A port sees only its own rings' enable edges, because a ring changes
    // port only while disabled
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      rec_en[p]    = i_rec[p].en;
      en_stable[p] = (rec_en[p] == rec_en_r[p]);
      for (int unsigned r = 0; r < RINGS; r++) begin
        if ((i_ring[r].port == 1'(p)) && (ring_en[r] != en_r[r])) begin
          en_stable[p] = 1'b0;
        end
      end
    end
  end

  assign ring_rise = ring_en & ~en_r;
  assign rec_rise  = rec_en & ~rec_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r     <= '0;
      rec_en_r <= '0;
    end else begin
      en_r     <= ring_en;
      rec_en_r <= rec_en;
    end
  end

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
  assign rec_rsv = rec_rsv_r[take_port];

  // ==========================================================================
  // Ring window decode
  // ==========================================================================

  route_t      route;
  hly_decode_t dec_active_first;
  hly_decode_t dec_active_last;
  hly_decode_t dec_shadow_first;
  hly_decode_t dec_shadow_last;
  logic        win_ok;
  logic        commit_hold;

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

  // ==========================================================================
  // Free space
  // ==========================================================================

  hly_ring_ptr_t                 ring_rsv;
  hly_ring_ptr_t                 ring_cons;
  logic          [PTR_OFF_W-1:0] ring_entries_sel;
  wide_t                         ring_fill;
  wide_t                         ring_free;
  logic                          ring_fits;
  burst_lines_t                  ring_short;
  wide_t                         ring_next;
  wide_t                         ring_cons_next;
  logic                          ring_order_ok;
  logic          [PTR_OFF_W-1:0] rec_entries;
  wide_t                         rec_fill;
  wide_t                         rec_free;
  logic                          rec_fits;
  burst_lines_t                  rec_short;
  wide_t                         rec_next;
  wide_t                         rec_cons_next;
  logic                          rec_order_ok;

  assign ring_rsv  = rsv_r[route.ring];
  assign ring_cons = i_ring[route.ring].cons;

  hly_ring_ptr #(
      .OFF_W (PTR_OFF_W),
      .SIZE_W(RING_SIZE_W),
      .UNIT_W(LINES_MB_W),
      .N_W   (BURST_LINES_W)
  ) u_ring_space (
      .i_size     (route.size),
      .i_cons     (ring_cons),
      .i_prod     (ring_rsv),
      .i_lines    (space.lines),
      .i_value    (ring_cons),
      .o_entries  (ring_entries_sel),
      .o_fill     (ring_fill),
      .o_free     (ring_free),
      .o_fits     (ring_fits),
      .o_short    (ring_short),
      .o_next     (ring_next),
      .o_cons_next(ring_cons_next),
      .o_order_ok (ring_order_ok)
  );

  hly_ring_ptr #(
      .OFF_W (PTR_OFF_W),
      .SIZE_W(RING_SIZE_W),
      .UNIT_W(LINES_MB_W),
      .N_W   (BURST_LINES_W)
  ) u_rec_space (
      .i_size     (rec.size),
      .i_cons     (rec.cons),
      .i_prod     (rec_rsv),
      .i_lines    (burst_lines_t'(1)),
      .i_value    (rec.cons),
      .o_entries  (rec_entries),
      .o_fill     (rec_fill),
      .o_free     (rec_free),
      .o_fits     (rec_fits),
      .o_short    (rec_short),
      .o_next     (rec_next),
      .o_cons_next(rec_cons_next),
      .o_order_ok (rec_order_ok)
  );

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The taken request is decided in one cycle and granted in the next. The
  // ports own disjoint rings and record rings, so a grant of one port never
  // changes what the other port's decision in the same cycle reads.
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
    dec_nxt.err_mb       = route.first;
    dec_nxt.err_off      = rsv_r[route.ring].off;

    if (take_any && en_stable[take_port] && rec.en && rec_fits) begin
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
        end else if (ring_fits || route.policy == POLICY_OVERWRITE) begin
          go                  = 1'b1;
          dec_nxt.stored      = 1'b1;
          dec_nxt.gnt.epoch   = epoch_r[route.ring];
          dec_nxt.gnt.win     = dec_active_first.idx;
          dec_nxt.gnt.iso     = dec_active_first.win.iso;
          dec_nxt.gnt.nt      = dec_active_first.win.nt;
          dec_nxt.gnt.part    = dec_active_first.win.part;
          dec_nxt.gnt.off     = ring_rsv.off;
          dec_nxt.gnt.ring_la = dec_active_first.pa[PA_W-1:LINE_OFF_W];
          dec_nxt.cons_check  = !ring_fits;
          dec_nxt.overwrite   = !ring_fits;
          dec_nxt.lost        = !ring_fits;
          dec_nxt.lost_lines  = ring_short;
        end else if (route.policy != POLICY_BACKPRESSURE) begin
          go                 = 1'b1;
          dec_nxt.gnt.drop   = DROP_FULL;
          dec_nxt.cons_check = 1'b1;
          dec_nxt.lost       = 1'b1;
        end
      end
    end
  end

  // Decide stale grants again
  logic                   cons_moved;
  logic                   handshake;
  logic [STASH_PORTS-1:0] port_grant;

  assign cons_moved = (i_ring[dec_r.gnt.ring].cons != dec_r.cons_used);

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      o_space_ready[p] = grant_r && (dec_port_r == port_t'(p)) && en_stable[p]
          && !(dec_r.cons_check && cons_moved);
      o_space_gnt[p] = dec_r.gnt;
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

  // ==========================================================================
  // Retirement pointer advance
  // ==========================================================================

  // A ring can be resized while disabled, but bursts granted before the disable
  // still advance its visible pointer in their own geometry.
  logic [      RINGS-1:0][RING_SIZE_W-1:0] size_r;
  logic [STASH_PORTS-1:0][RING_SIZE_W-1:0] rec_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r     <= '0;
      rec_size_r <= '0;
    end else begin
      for (int unsigned r = 0; r < RINGS; r++) begin
        if (i_ring[r].en) begin
          size_r[r] <= i_ring[r].size;
        end
      end
      for (int unsigned p = 0; p < STASH_PORTS; p++) begin
        if (i_rec[p].en) begin
          rec_size_r[p] <= i_rec[p].size;
        end
      end
    end
  end

  wide_t [STASH_PORTS-1:0] retire_next;
  wide_t [STASH_PORTS-1:0] rec_vis_next;
  logic  [STASH_PORTS-1:0] unused_retire;

  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_retire
    hly_ring_ptr_t                 retire_vis;
    logic          [PTR_OFF_W-1:0] retire_entries;
    wide_t                         retire_fill;
    wide_t                         retire_free;
    logic                          retire_fits;
    burst_lines_t                  retire_short;
    wide_t                         retire_cons_next;
    logic                          retire_order_ok;
    logic          [PTR_OFF_W-1:0] rec_vis_entries;
    wide_t                         rec_vis_fill;
    wide_t                         rec_vis_free;
    logic                          rec_vis_fits;
    burst_lines_t                  rec_vis_short;
    wide_t                         rec_vis_cons_next;
    logic                          rec_vis_order_ok;

    assign retire_vis = vis_r[i_retire[p].ring];

    hly_ring_ptr #(
        .OFF_W (PTR_OFF_W),
        .SIZE_W(RING_SIZE_W),
        .UNIT_W(LINES_MB_W),
        .N_W   (BURST_LINES_W)
    ) u_ring_retire (
        .i_size     (size_r[i_retire[p].ring]),
        .i_cons     (retire_vis),
        .i_prod     (retire_vis),
        .i_lines    (i_retire[p].lines),
        .i_value    (retire_vis),
        .o_entries  (retire_entries),
        .o_fill     (retire_fill),
        .o_free     (retire_free),
        .o_fits     (retire_fits),
        .o_short    (retire_short),
        .o_next     (retire_next[p]),
        .o_cons_next(retire_cons_next),
        .o_order_ok (retire_order_ok)
    );

    hly_ring_ptr #(
        .OFF_W (PTR_OFF_W),
        .SIZE_W(RING_SIZE_W),
        .UNIT_W(LINES_MB_W),
        .N_W   (BURST_LINES_W)
    ) u_rec_retire (
        .i_size     (rec_size_r[p]),
        .i_cons     (rec_vis_r[p]),
        .i_prod     (rec_vis_r[p]),
        .i_lines    (burst_lines_t'(1)),
        .i_value    (rec_vis_r[p]),
        .o_entries  (rec_vis_entries),
        .o_fill     (rec_vis_fill),
        .o_free     (rec_vis_free),
        .o_fits     (rec_vis_fits),
        .o_short    (rec_vis_short),
        .o_next     (rec_vis_next[p]),
        .o_cons_next(rec_vis_cons_next),
        .o_order_ok (rec_vis_order_ok)
    );

    assign unused_retire[p] = ^{
      retire_entries, retire_fill, retire_free, retire_fits, retire_short,
      retire_cons_next, retire_order_ok, rec_vis_entries, rec_vis_fill, rec_vis_free,
      rec_vis_fits, rec_vis_short, rec_vis_cons_next, rec_vis_order_ok
    };
  end

  logic unused_ptr;
  assign unused_ptr = ^{
    unused_retire, dec_active_last.win, dec_active_last.pa, dec_shadow_first.win,
    dec_shadow_first.pa, dec_shadow_last.win, dec_shadow_last.pa,
    ring_fill, ring_free, ring_order_ok, rec_entries, rec_fill, rec_free, rec_short,
    rec_cons_next, rec_order_ok
  };

  // ==========================================================================
  // Pointer and count updates
  // ==========================================================================

  // The first stale_r retirements after an enable belong to earlier bursts and leave
  // the new producer alone. The epoch bit alone fails once a ring is enabled twice.
  // Both ports can retire in one cycle, always into different rings.
  logic [STASH_PORTS-1:0] ring_retire;
  logic                   ring_grant;

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      ring_retire[p] = i_retire_valid[p] && i_retire[p].stored;
    end
  end

  assign ring_grant = handshake && dec_r.stored;

  always_comb begin
    rsv_nxt          = rsv_r;
    vis_nxt          = vis_r;
    inflight_nxt     = inflight_r;
    stale_nxt        = stale_r;
    rec_rsv_nxt      = rec_rsv_r;
    rec_vis_nxt      = rec_vis_r;
    rec_inflight_nxt = rec_inflight_r;
    rec_stale_nxt    = rec_stale_r;
    win_cnt_nxt      = win_cnt_r;

    // Grant update
    if (handshake) begin
      rec_rsv_nxt[dec_port_r]      = dec_r.rec_next;
      rec_inflight_nxt[dec_port_r] = rec_inflight_nxt[dec_port_r] + cnt_t'(1);
    end
    if (ring_grant) begin
      rsv_nxt[dec_r.gnt.ring]      = dec_r.prod_next;
      inflight_nxt[dec_r.gnt.ring] = inflight_nxt[dec_r.gnt.ring] + cnt_t'(1);
      win_cnt_nxt[dec_r.gnt.win]   = win_cnt_nxt[dec_r.gnt.win] + win_cnt_t'(1);
    end

    // Retirement update
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      if (i_retire_valid[p]) begin
        rec_inflight_nxt[p] = rec_inflight_nxt[p] - cnt_t'(1);
        if (rec_stale_r[p] != '0) begin
          rec_stale_nxt[p] = rec_stale_r[p] - cnt_t'(1);
        end else begin
          rec_vis_nxt[p] = rec_vis_next[p];
        end
      end
      if (ring_retire[p]) begin
        inflight_nxt[i_retire[p].ring] = inflight_nxt[i_retire[p].ring] - cnt_t'(1);
        win_cnt_nxt[i_retire[p].win]   = win_cnt_nxt[i_retire[p].win] - win_cnt_t'(1);
        if (stale_r[i_retire[p].ring] != '0) begin
          stale_nxt[i_retire[p].ring] = stale_r[i_retire[p].ring] - cnt_t'(1);
        end else begin
          vis_nxt[i_retire[p].ring] = retire_next[p];
        end
      end
    end

    // Enable edges
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (ring_rise[r]) begin
        rsv_nxt[r]   = '0;
        vis_nxt[r]   = '0;
        stale_nxt[r] = inflight_nxt[r];
      end
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      if (rec_rise[p]) begin
        rec_rsv_nxt[p]   = '0;
        rec_vis_nxt[p]   = '0;
        rec_stale_nxt[p] = rec_inflight_nxt[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r          <= '0;
      vis_r          <= '0;
      epoch_r        <= '0;
      inflight_r     <= '0;
      stale_r        <= '0;
      rec_rsv_r      <= '0;
      rec_vis_r      <= '0;
      rec_inflight_r <= '0;
      rec_stale_r    <= '0;
      win_cnt_r      <= '0;
    end else begin
      rsv_r          <= rsv_nxt;
      vis_r          <= vis_nxt;
      epoch_r        <= epoch_r ^ ring_rise;
      inflight_r     <= inflight_nxt;
      stale_r        <= stale_nxt;
      rec_rsv_r      <= rec_rsv_nxt;
      rec_vis_r      <= rec_vis_nxt;
      rec_inflight_r <= rec_inflight_nxt;
      rec_stale_r    <= rec_stale_nxt;
      win_cnt_r      <= win_cnt_nxt;
    end
  end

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
  // Loss counts
  // ==========================================================================

  // The 64-bit add is kept a cycle behind the grant, off the decision path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_add_r <= 1'b0;
    end else begin
      loss_add_r <= handshake && dec_r.lost;
    end
    loss_ring_r  <= dec_r.gnt.ring;
    loss_lines_r <= dec_r.lost_lines;
  end

  always_comb begin
    loss_nxt = loss_r;
    if (loss_add_r) begin
      loss_nxt[loss_ring_r] = loss_r[loss_ring_r] + COUNT_W'(loss_lines_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_r <= '0;
      snap_r <= '0;
    end else begin
      loss_r <= loss_nxt;
      if (i_snapshot) begin
        snap_r <= loss_nxt;
      end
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
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      o_win_busy[w] = (win_cnt_r[w] != '0);
    end
    for (int unsigned r = 0; r < RINGS; r++) begin
      o_ring_inflight[r] = (inflight_r[r] != '0);
    end
  end

  // The visible pointers read 0 in the cycle before their reset, so no check pairs
  // the new consumer with the old producer.
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      o_ring_prod[r] = ring_rise[r] ? '0 : vis_r[r];
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      o_rec_prod[p] = rec_rise[p] ? '0 : rec_vis_r[p];
    end
  end

  assign o_ring_loss = snap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [  RINGS-1:0] ring_ordered;
  logic [  RINGS-1:0] ring_fill_ok;
  logic [WINDOWS-1:0] win_cnt_ok;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_ordered[r] = !(en_r[r] && i_ring[r].en) || (stale_r[r] != '0) ||
          (ring_distance(vis_r[r], rsv_r[r], ring_entries(i_ring[r].size)) <=
           {1'b0, ring_entries(i_ring[r].size)});
      ring_fill_ok[r] = !(en_r[r] && i_ring[r].en) ||
          (ring_distance(i_ring[r].cons, rsv_r[r], ring_entries(i_ring[r].size)) <=
           {1'b0, ring_entries(i_ring[r].size)});
    end
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      win_cnt_ok[w] = (win_cnt_r[w] <= win_cnt_t'(STASH_PORTS * INFLIGHT));
    end
  end

  a_win_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_cnt_ok == '1);

  a_reserved_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_ordered == '1);

  a_fill_within_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_fill_ok == '1);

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

  // Two retirements in one cycle never share a ring
  a_retire_rings_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_retire == '1 |-> i_retire[0].ring != i_retire[STASH_PORTS-1].ring);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring_check
    a_ring_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r[r] <= cnt_t'(INFLIGHT));

    a_port_held_while_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) en_r[r] && i_ring[r].en |-> $stable(
        i_ring[r].port
    ));

    a_port_change_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
        i_ring[r].port
    ) |-> $past(
        inflight_r[r] == '0
    ));
  end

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
      if (!i_rst_n || rec_rise[p]) begin
        rec_slot_r[p] <= '0;
      end else if (port_grant[p]) begin
        rec_slot_r[p] <= rec_slot_step[p];
      end
    end
  end

  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_port_check
    localparam int unsigned OTHER = (p + 1) % STASH_PORTS;

    logic rec_ordered;
    logic rec_fill_ok;

    assign rec_ordered = !(rec_en_r[p] && i_rec[p].en) || (rec_stale_r[p] != '0) || (ring_distance(
        rec_vis_r[p], rec_rsv_r[p], ring_entries(i_rec[p].size)
    ) <= {1'b0, ring_entries(
        i_rec[p].size
    )});
    assign rec_fill_ok = !(rec_en_r[p] && i_rec[p].en) || (ring_distance(
        i_rec[p].cons, rec_rsv_r[p], ring_entries(i_rec[p].size)
    ) <= {1'b0, ring_entries(
        i_rec[p].size
    )});

    a_space_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_space_valid[p] && !o_space_ready[p] |=> i_space_valid[p] && $stable(
        i_space[p]
    ));

    a_ready_with_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_space_ready[p] |-> i_space_valid[p]);

    a_grant_needs_record_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_grant[p] |-> i_rec[p].en);

    // Decision stage order between the ports
    a_grant_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_space_ready[p] |-> $past(
        go && take_port == port_t'(p) && !port_grant[p]
    ));

    a_grant_not_twice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) port_grant[p] |=> !port_grant[p]);

    a_other_port_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_any && take_port == port_t'(OTHER) && i_space_valid[p] && !o_space_ready[p]
        |=> take_any && take_port == port_t'(p));

    // Records of each port in its own slot order
    a_record_slot_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_grant[p] |-> o_space_gnt[p].rec_la == {i_rec[p].base, (LA_W - MB_W)'(0)} + la_t'(rec_slot_r[p]));

    a_record_ring_own_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !port_grant[p] && !rec_rise[p] |=> $stable(
        rec_rsv_r[p]
    ));

    a_rec_count_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[p] |-> rec_inflight_r[p] != '0);

    a_rec_count_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_inflight_r[p] <= cnt_t'(INFLIGHT));

    a_rec_reserved_not_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_ordered && rec_fill_ok);

    a_win_count_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_retire[p] |-> win_cnt_r[i_retire[p].win] != '0);

    a_ring_count_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_retire[p] |-> inflight_r[i_retire[p].ring] != '0);

    a_retire_to_own_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_retire[p] |-> i_ring[i_retire[p].ring].port == 1'(p));

    a_stale_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ring_retire[p] && (i_retire[p].epoch != epoch_r[i_retire[p].ring])
        |-> stale_r[i_retire[p].ring] != '0);
  end
`endif

endmodule
