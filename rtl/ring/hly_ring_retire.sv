// ============================================================================
// hly_ring_retire.sv : ring pointers, retirements, counts and losses
// ============================================================================

module hly_ring_retire
  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_ring_pkg::*;
#(
    parameter int unsigned INFLIGHT = STASH_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and enable edges
    input hly_ring_cfg_t [      RINGS-1:0] i_ring,
    input hly_rec_ring_t [STASH_PORTS-1:0] i_rec,
    input logic          [      RINGS-1:0] i_ring_rise,
    input logic          [STASH_PORTS-1:0] i_rec_rise,
    input hly_cap_cfg_t  [      RINGS-1:0] i_cap,

    // Granted decision
    input logic          [STASH_PORTS-1:0] i_port_grant,
    input port_t                           i_dec_port,
    input hly_ring_dec_t                   i_dec,
    input logic                            i_end_burst,

    // Burst retirements
    input  logic        [STASH_PORTS-1:0] i_retire_valid,
    input  hly_retire_t [STASH_PORTS-1:0] i_retire,
    output logic        [STASH_PORTS-1:0] o_retire_moved,

    // Reserved pointers to the decision stage
    output hly_ring_ptr_t [      RINGS-1:0] o_ring_rsv,
    output logic          [      RINGS-1:0] o_ring_epoch,
    output hly_ring_ptr_t [STASH_PORTS-1:0] o_rec_rsv,

    // Visible pointers, counts and losses
    output hly_ring_ptr_t [      RINGS-1:0]              o_ring_prod,
    output logic          [      RINGS-1:0]              o_ring_inflight,
    output hly_ring_ptr_t [STASH_PORTS-1:0]              o_rec_prod,
    output logic          [    WINDOWS-1:0]              o_win_busy,
    input  logic                                         i_snapshot,
    output logic          [      RINGS-1:0][COUNT_W-1:0] o_ring_loss
);

  localparam int unsigned CNT_W = $clog2(INFLIGHT + 1);
  localparam int unsigned WIN_CNT_W = $clog2(STASH_PORTS * INFLIGHT + 1);

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [WIN_CNT_W-1:0] win_cnt_t;
  typedef logic [PTR_OFF_W:0] wide_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // Ring pointers and counts
  hly_ring_ptr_t [      RINGS-1:0]              rsv_r;
  hly_ring_ptr_t [      RINGS-1:0]              rsv_nxt;
  hly_ring_ptr_t [      RINGS-1:0]              vis_r;
  hly_ring_ptr_t [      RINGS-1:0]              vis_nxt;
  logic          [      RINGS-1:0]              epoch_r;
  cnt_t          [      RINGS-1:0]              inflight_r;
  cnt_t          [      RINGS-1:0]              inflight_nxt;
  cnt_t          [      RINGS-1:0]              stale_r;
  cnt_t          [      RINGS-1:0]              stale_nxt;
  logic          [      RINGS-1:0][COUNT_W-1:0] loss_r;
  logic          [      RINGS-1:0][COUNT_W-1:0] loss_nxt;
  logic          [      RINGS-1:0][COUNT_W-1:0] snap_r;

  // Record ring pointers and counts
  hly_ring_ptr_t [STASH_PORTS-1:0]              rec_rsv_r;
  hly_ring_ptr_t [STASH_PORTS-1:0]              rec_rsv_nxt;
  hly_ring_ptr_t [STASH_PORTS-1:0]              rec_vis_r;
  hly_ring_ptr_t [STASH_PORTS-1:0]              rec_vis_nxt;
  cnt_t          [STASH_PORTS-1:0]              rec_inflight_r;
  cnt_t          [STASH_PORTS-1:0]              rec_inflight_nxt;
  cnt_t          [STASH_PORTS-1:0]              rec_stale_r;
  cnt_t          [STASH_PORTS-1:0]              rec_stale_nxt;

  // Window counts
  win_cnt_t      [    WINDOWS-1:0]              win_cnt_r;
  win_cnt_t      [    WINDOWS-1:0]              win_cnt_nxt;

  // Loss, a cycle after grant
  logic                                         loss_add_r;
  ring_t                                        loss_ring_r;
  burst_lines_t                                 loss_lines_r;

  // Grant
  logic                                         handshake;
  logic                                         ring_grant;

  assign handshake  = (i_port_grant != '0);
  assign ring_grant = handshake && i_dec.stored;

  // ==========================================================================
  // Retirement pointer advance
  // ==========================================================================

  // A ring can be resized while disabled, but bursts granted before the disable
  // still advance its visible pointer in their own geometry.
  logic       [      RINGS-1:0][RING_SIZE_W-1:0] size_r;
  logic       [      RINGS-1:0]                  cap_r;
  log2_segs_t [      RINGS-1:0]                  log2_segs_r;
  logic       [STASH_PORTS-1:0][RING_SIZE_W-1:0] rec_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r      <= '0;
      cap_r       <= '0;
      log2_segs_r <= '0;
      rec_size_r  <= '0;
    end else begin
      for (int unsigned r = 0; r < RINGS; r++) begin
        if (i_ring[r].en) begin
          size_r[r]      <= i_ring[r].size;
          cap_r[r]       <= (i_ring[r].policy == POLICY_CAPTURE);
          log2_segs_r[r] <= i_cap[r].log2_segs;
        end
      end
      for (int unsigned p = 0; p < STASH_PORTS; p++) begin
        if (i_rec[p].en) begin
          rec_size_r[p] <= i_rec[p].size;
        end
      end
    end
  end

  // A capture ring's visible pointer is also kept from the first line of its
  // segment, with the segment and its base
  hly_ring_ptr_t [      RINGS-1:0] seg_vis_r;
  hly_ring_ptr_t [      RINGS-1:0] seg_vis_nxt;
  seg_t          [      RINGS-1:0] vis_seg_r;
  seg_t          [      RINGS-1:0] vis_seg_nxt;
  ring_off_t     [      RINGS-1:0] vis_base_r;
  ring_off_t     [      RINGS-1:0] vis_base_nxt;

  wide_t         [STASH_PORTS-1:0] retire_next;
  wide_t         [STASH_PORTS-1:0] rec_vis_next;
  logic          [STASH_PORTS-1:0] unused_retire;
  hly_ring_ptr_t [STASH_PORTS-1:0] cap_vis_next;
  hly_ring_ptr_t [STASH_PORTS-1:0] cap_seg_vis_next;
  ring_off_t     [STASH_PORTS-1:0] cap_base_next;

  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_retire
    ring_t                         retire_ring;
    logic                          retire_cap;
    ring_off_t                     retire_base;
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

    assign retire_ring = i_retire[p].ring;
    assign retire_cap  = cap_r[retire_ring];
    assign retire_vis  = retire_cap ? seg_vis_r[retire_ring] : vis_r[retire_ring];

    hly_ring_ptr #(
        .OFF_W (PTR_OFF_W),
        .SIZE_W(RING_SIZE_W),
        .UNIT_W(LINES_MB_W),
        .N_W   (BURST_LINES_W)
    ) u_ring_retire (
        .i_size     (size_r[retire_ring]),
        .i_shift    (retire_cap ? log2_segs_r[retire_ring] : '0),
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
        .i_shift    ('0),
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

    // Capture ring: within the segment of the pointer, or from the first line
    // of the burst's own segment after a segment change
    assign retire_base = seg_base_of(
        i_retire[p].seg, size_r[retire_ring], log2_segs_r[retire_ring]
    );

    always_comb begin
      if (i_retire[p].seg == vis_seg_r[retire_ring]) begin
        cap_seg_vis_next[p] = retire_next[p];
        cap_base_next[p]    = vis_base_r[retire_ring];
      end else begin
        cap_seg_vis_next[p] = {vis_r[retire_ring].wrap, PTR_OFF_W'(i_retire[p].lines)};
        cap_base_next[p]    = retire_base;
      end
      cap_vis_next[p] = {cap_seg_vis_next[p].wrap, cap_base_next[p] + cap_seg_vis_next[p].off};
    end

    assign unused_retire[p] = ^{
      retire_entries, retire_fill, retire_free, retire_fits, retire_short,
      retire_cons_next, retire_order_ok, rec_vis_entries, rec_vis_fill, rec_vis_free,
      rec_vis_fits, rec_vis_short, rec_vis_cons_next, rec_vis_order_ok
    };
  end

  logic unused_dec;
  assign unused_dec = ^{
    unused_retire, i_dec.gnt.drop, i_dec.gnt.rec_la, i_dec.gnt.rec_part, i_dec.gnt.epoch,
    i_dec.gnt.iso, i_dec.gnt.nt, i_dec.gnt.part, i_dec.gnt.off, i_dec.gnt.ring_la,
    i_dec.gnt.entries, i_dec.cons_check, i_dec.overwrite, i_dec.cons_used, i_dec.cons_next,
    i_dec.nowin, i_dec.err_mb, i_dec.err_off, i_dec.gnt.seg, i_dec.gnt.seg_base,
    i_dec.gnt.trig_burst, i_dec.gnt.end_burst, i_dec.lines, i_dec.cap, i_dec.cap_armed,
    i_dec.cap_post, i_dec.cap_reach, i_retire[0].end_burst, i_retire[STASH_PORTS-1].end_burst
  };

  // ==========================================================================
  // Pointer and count updates
  // ==========================================================================

  // The first stale_r retirements after an enable belong to earlier bursts and leave
  // the new producer alone. The epoch bit alone fails once a ring is enabled twice.
  // Both ports can retire in one cycle, always into different rings.
  logic [STASH_PORTS-1:0] ring_retire;

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      ring_retire[p] = i_retire_valid[p] && i_retire[p].stored;
    end
  end

  always_comb begin
    rsv_nxt          = rsv_r;
    vis_nxt          = vis_r;
    seg_vis_nxt      = seg_vis_r;
    vis_seg_nxt      = vis_seg_r;
    vis_base_nxt     = vis_base_r;
    inflight_nxt     = inflight_r;
    stale_nxt        = stale_r;
    rec_rsv_nxt      = rec_rsv_r;
    rec_vis_nxt      = rec_vis_r;
    rec_inflight_nxt = rec_inflight_r;
    rec_stale_nxt    = rec_stale_r;
    win_cnt_nxt      = win_cnt_r;

    // Grant update
    if (handshake) begin
      rec_rsv_nxt[i_dec_port]      = i_dec.rec_next;
      rec_inflight_nxt[i_dec_port] = rec_inflight_nxt[i_dec_port] + cnt_t'(1);
    end
    // An end burst moves a capture ring to the first line of its new segment
    if (ring_grant) begin
      rsv_nxt[i_dec.gnt.ring] = i_dec.prod_next;
      if (i_end_burst) begin
        rsv_nxt[i_dec.gnt.ring].off = '0;
      end
      inflight_nxt[i_dec.gnt.ring] = inflight_nxt[i_dec.gnt.ring] + cnt_t'(1);
      win_cnt_nxt[i_dec.gnt.win]   = win_cnt_nxt[i_dec.gnt.win] + win_cnt_t'(1);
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
        end else if (cap_r[i_retire[p].ring]) begin
          vis_nxt[i_retire[p].ring]      = cap_vis_next[p];
          seg_vis_nxt[i_retire[p].ring]  = cap_seg_vis_next[p];
          vis_seg_nxt[i_retire[p].ring]  = i_retire[p].seg;
          vis_base_nxt[i_retire[p].ring] = cap_base_next[p];
        end else begin
          vis_nxt[i_retire[p].ring] = retire_next[p];
        end
      end
    end

    // Enable edges
    for (int unsigned r = 0; r < RINGS; r++) begin
      if (i_ring_rise[r]) begin
        rsv_nxt[r]      = '0;
        vis_nxt[r]      = '0;
        seg_vis_nxt[r]  = '0;
        vis_seg_nxt[r]  = '0;
        vis_base_nxt[r] = '0;
        stale_nxt[r]    = inflight_nxt[r];
      end
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      if (i_rec_rise[p]) begin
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
      seg_vis_r      <= '0;
      vis_seg_r      <= '0;
      vis_base_r     <= '0;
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
      seg_vis_r      <= seg_vis_nxt;
      vis_seg_r      <= vis_seg_nxt;
      vis_base_r     <= vis_base_nxt;
      epoch_r        <= epoch_r ^ i_ring_rise;
      inflight_r     <= inflight_nxt;
      stale_r        <= stale_nxt;
      rec_rsv_r      <= rec_rsv_nxt;
      rec_vis_r      <= rec_vis_nxt;
      rec_inflight_r <= rec_inflight_nxt;
      rec_stale_r    <= rec_stale_nxt;
      win_cnt_r      <= win_cnt_nxt;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      o_retire_moved[p] = ring_retire[p] && (stale_r[i_retire[p].ring] == '0);
    end
  end

  assign o_ring_rsv   = rsv_r;
  assign o_ring_epoch = epoch_r;
  assign o_rec_rsv    = rec_rsv_r;

  // ==========================================================================
  // Loss counts
  // ==========================================================================

  // The 64-bit add is kept a cycle behind the grant, off the decision path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_add_r <= 1'b0;
    end else begin
      loss_add_r <= handshake && i_dec.lost;
    end
    loss_ring_r  <= i_dec.gnt.ring;
    loss_lines_r <= i_dec.lost_lines;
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
      o_ring_prod[r] = i_ring_rise[r] ? '0 : vis_r[r];
    end
    for (int unsigned p = 0; p < STASH_PORTS; p++) begin
      o_rec_prod[p] = i_rec_rise[p] ? '0 : rec_vis_r[p];
    end
  end

  assign o_ring_loss = snap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Enabled in this cycle and the last, so without a rising edge
  logic [  RINGS-1:0] ring_ordered;
  logic [  RINGS-1:0] ring_fill_ok;
  logic [WINDOWS-1:0] win_cnt_ok;

  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_ordered[r] = !(i_ring[r].en && !i_ring_rise[r]) || (stale_r[r] != '0) || cap_r[r] ||
          (ring_distance(vis_r[r], rsv_r[r], ring_entries(i_ring[r].size)) <=
           {1'b0, ring_entries(i_ring[r].size)});
      ring_fill_ok[r] = !(i_ring[r].en && !i_ring_rise[r]) || cap_r[r] ||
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

  // Two retirements in one cycle never share a ring
  a_retire_rings_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_retire == '1 |-> i_retire[0].ring != i_retire[STASH_PORTS-1].ring);

  for (genvar r = 0; r < RINGS; r++) begin : g_ring_check
    a_ring_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r[r] <= cnt_t'(INFLIGHT));

    a_port_change_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $past(i_rst_n) && $changed(i_ring[r].port) |-> $past(inflight_r[r] == '0));
  end

  for (genvar p = 0; p < STASH_PORTS; p++) begin : g_port_check
    logic rec_ordered;
    logic rec_fill_ok;

    assign rec_ordered = !(i_rec[p].en && !i_rec_rise[p]) || (rec_stale_r[p] != '0) ||
        (ring_distance(rec_vis_r[p], rec_rsv_r[p], ring_entries(i_rec[p].size)) <=
         {1'b0, ring_entries(i_rec[p].size)});
    assign rec_fill_ok = !(i_rec[p].en && !i_rec_rise[p]) ||
        (ring_distance(i_rec[p].cons, rec_rsv_r[p], ring_entries(i_rec[p].size)) <=
         {1'b0, ring_entries(i_rec[p].size)});

    a_record_ring_own_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_port_grant[p] && !i_rec_rise[p] ##1 $past(i_rst_n) |-> $stable(rec_rsv_r[p]));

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
