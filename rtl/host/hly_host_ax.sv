// ============================================================================
// hly_host_ax.sv : address channel decode, checks and commit hold
// ============================================================================

module hly_host_ax
  import hly_pkg::*;
  import hly_host_pkg::*;
#(
    parameter int unsigned ERR_SRC = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // AXI address channel
    input  logic                         i_valid,
    output logic                         o_ready,
    input  axi_id_t                      i_id,
    input  pa_t                          i_addr,
    input  axi_len_t                     i_len,
    input  axi_size_t                    i_size,
    input  axi_burst_t                   i_burst,
    input  logic       [HOST_USER_W-1:0] i_user,

    // Windows and settings
    input hly_win_table_t               i_win_active,
    input hly_win_table_t               i_win_shadow,
    input logic           [WINDOWS-1:0] i_win_changed,
    input logic                         i_commit_pending,
    input logic           [  RINGS-1:0] i_ring_overwrite,

    // Uncached stream position
    input  unc_seq_t i_mark,
    output unc_seq_t o_mark,
    output ax_wait_t o_unc_waiting,

    // Accepted transaction
    output logic          o_valid,
    output win_mask_t     o_busy_slice,
    output logic          o_busy_valid,
    output win_idx_t      o_busy_win,
    output hly_host_txn_t o_txn,
    input  logic          i_ready,

    // Decode and burst errors
    output logic     o_err_valid,
    output hly_err_t o_err,
    input  logic     i_err_taken
);

  localparam int unsigned SPAN_W = 16;

  typedef logic [SPAN_W-1:0] span_t;

  // ==========================================================================
  // Port register slice
  // ==========================================================================

  logic         take;
  logic         skid_ready;
  hly_host_ax_t in_phase;
  logic         head_valid;
  hly_host_ax_t head;
  logic         head_ready;
  logic         spare_valid;
  hly_host_ax_t spare;
  logic         in_burst_err;
  logic         in_hit;
  logic         in_cacheable;
  win_mask_t    in_first_active;

  logic         seen_r;
  logic         clear_r;

  assign o_ready = i_enable && skid_ready && (!i_commit_pending || (seen_r && clear_r));
  assign take    = i_valid && o_ready;

  // Burst checks before the slice
  span_t in_bytes;
  span_t in_end;
  logic  in_wrap_ok;

  always_comb begin
    in_bytes = span_t'(1) << i_size;
    in_end = (span_t'(i_addr[PAGE_OFF_W-1:0]) & ~(in_bytes - span_t'(1))) + ((span_t'(i_len) + span_t'(1)) << i_size);
    in_wrap_ok = ((i_len == 8'd1) || (i_len == 8'd3) || (i_len == 8'd7) || (i_len == 8'd15)) &&
                 ((span_t'(i_addr[PAGE_OFF_W-1:0]) & (in_bytes - span_t'(1))) == '0);

    in_burst_err = (i_size > AXI_SIZE_W'(MAX_SIZE));
    case (i_burst)
      BURST_INCR:  in_burst_err = in_burst_err || (in_end > span_t'(1 << PAGE_OFF_W));
      BURST_WRAP:  in_burst_err = in_burst_err || !in_wrap_ok;
      BURST_FIXED: in_burst_err = in_burst_err;
      default:     in_burst_err = 1'b1;
    endcase
  end

  always_comb begin
    in_phase           = '0;
    in_phase.id        = i_id;
    in_phase.addr      = i_addr;
    in_phase.len       = i_len;
    in_phase.size      = i_size;
    in_phase.burst     = i_burst;
    in_phase.user      = i_user;
    in_phase.burst_err = in_burst_err;
    in_phase.win_hot   = in_first_active;
    in_phase.unc       = in_hit && !in_cacheable && !in_burst_err;
    in_phase.mark      = i_mark;
  end

  hly_host_skid #(
      .T(hly_host_ax_t)
  ) u_skid (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (take),
      .i_data       (in_phase),
      .o_ready      (skid_ready),
      .o_valid      (head_valid),
      .o_data       (head),
      .i_ready      (head_ready),
      .o_spare_valid(spare_valid),
      .o_spare_data (spare)
  );

  // ==========================================================================
  // Held address phase
  // ==========================================================================

  logic                              vld_r;
  logic                              vld_nxt;
  axi_id_t                           id_r;
  pa_t                               addr_r;
  axi_len_t                          len_r;
  axi_size_t                         size_r;
  axi_burst_t                        burst_r;
  logic        [    HOST_USER_W-1:0] user_r;
  logic                              unc_r;
  unc_seq_t                          mark_r;

  // Burst shape at capture
  logic                              burst_err_r;
  page_off_t                         first_off_r;
  logic        [        VISIT_W-1:0] visits_r;
  line_idx_t                         line_mask_r;
  logic                              first_full_r;
  logic                              last_full_r;
  logic                              mid_full_r;
  logic        [  PIECE_BEATS_W-1:0] first_beats_r;
  logic        [  PIECE_BEATS_W-1:0] mid_beats_r;
  logic        [  PIECE_BEATS_W-1:0] last_beats_r;

  // Decode of the capture cycle
  hly_decode_t                       dec_r;
  logic        [PA_W-PAGE_OFF_W-1:0] page_r;
  logic                              ring_overwrite_r;

  logic                              capture;
  logic                              accept;
  logic                              txn_err;

  logic                              err_vld_r;
  logic                              err_vld_nxt;
  hly_err_t                          err_r;

  assign txn_err    = !dec_r.hit || burst_err_r;
  assign o_valid    = vld_r && !(txn_err && err_vld_r);
  assign accept     = o_valid && i_ready;
  assign head_ready = !vld_r || accept;
  assign capture    = head_valid && head_ready;
  assign vld_nxt    = capture || (vld_r && !accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= 1'b0;
    end else begin
      vld_r <= vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      id_r    <= head.id;
      addr_r  <= head.addr;
      len_r   <= head.len;
      size_r  <= head.size;
      burst_r <= head.burst;
      user_r  <= head.user;
      unc_r   <= head.unc;
      mark_r  <= head.mark;
    end
  end

  assign o_mark = mark_r;
  assign o_unc_waiting = ax_wait_t'(vld_r && unc_r && !accept) + ax_wait_t'(head_valid && head.unc) +
                         ax_wait_t'(spare_valid && spare.unc);

  // ==========================================================================
  // Burst checks and line visits
  // ==========================================================================

  span_t                         bytes;
  span_t                         total;
  span_t                         start;
  span_t                         end_excl;
  span_t                         last_beat;
  logic                          line_aligned;
  page_off_t                     first_off;
  logic      [      VISIT_W-1:0] visits;
  line_idx_t                     line_mask;
  logic                          first_full;
  logic                          last_full;
  logic                          mid_full;
  logic      [PIECE_BEATS_W-1:0] first_beats;
  logic      [PIECE_BEATS_W-1:0] mid_beats;
  logic      [PIECE_BEATS_W-1:0] last_beats;
  logic      [     LINE_IDX_W:0] span_lines;

  always_comb begin
    bytes        = span_t'(1) << head.size;
    total        = (span_t'(head.len) + span_t'(1)) << head.size;
    start        = span_t'(head.addr[PAGE_OFF_W-1:0]) & ~(bytes - span_t'(1));
    end_excl     = start + total;
    last_beat    = end_excl - bytes;
    line_aligned = (head.addr[LINE_OFF_W-1:0] == '0);
    span_lines   = (LINE_IDX_W + 1)'(total >> LINE_OFF_W);

    mid_beats    = PIECE_BEATS_W'(LINE_BYTES >> head.size);
    first_off    = head.addr[PAGE_OFF_W-1:0];
    visits       = VISIT_W'(1);
    line_mask    = '0;
    first_full   = 1'b0;
    last_full    = 1'b0;
    mid_full     = 1'b0;
    first_beats  = PIECE_BEATS_W'(1);
    last_beats   = PIECE_BEATS_W'(1);

    case (head.burst)
      BURST_INCR: begin
        visits = VISIT_W'(last_beat[PAGE_OFF_W-1:LINE_OFF_W]) -
                 VISIT_W'(head.addr[PAGE_OFF_W-1:LINE_OFF_W]) + VISIT_W'(1);
        line_mask = '1;
        mid_full = 1'b1;
        first_full = line_aligned && ((visits != VISIT_W'(1)) || (end_excl[LINE_OFF_W-1:0] == '0));
        last_full = (end_excl[LINE_OFF_W-1:0] == '0) && ((visits != VISIT_W'(1)) || line_aligned);
        if (visits == VISIT_W'(1)) begin
          first_beats = PIECE_BEATS_W'(head.len) + PIECE_BEATS_W'(1);
        end else begin
          first_beats = PIECE_BEATS_W'((span_t'(LINE_BYTES) - span_t'(start[LINE_OFF_W-1:0])) >> head.size);
        end
        last_beats = PIECE_BEATS_W'(last_beat[LINE_OFF_W-1:0] >> head.size) + PIECE_BEATS_W'(1);
      end

      BURST_WRAP: begin
        mid_full = 1'b1;
        if (total <= span_t'(LINE_BYTES)) begin
          // A wrap inside one line is sent from its boundary, so its piece stays in the line
          first_off   = head.addr[PAGE_OFF_W-1:0] & ~page_off_t'(total - span_t'(1));
          first_full  = (total == span_t'(LINE_BYTES));
          last_full   = first_full;
          first_beats = PIECE_BEATS_W'(head.len) + PIECE_BEATS_W'(1);
        end else begin
          line_mask  = line_idx_t'(span_lines - 1'b1);
          visits     = VISIT_W'(span_lines) + VISIT_W'(!line_aligned);
          first_full = line_aligned;
          last_full  = line_aligned;
          if (line_aligned) begin
            first_beats = mid_beats;
            last_beats  = mid_beats;
          end else begin
            first_beats = PIECE_BEATS_W'((span_t'(LINE_BYTES) - span_t'(head.addr[LINE_OFF_W-1:0])) >> head.size);
            last_beats  = PIECE_BEATS_W'(span_t'(head.addr[LINE_OFF_W-1:0]) >> head.size);
          end
        end
      end

      // FIXED, one line per beat
      default: begin
        visits    = VISIT_W'(head.len) + VISIT_W'(1);
        mid_beats = PIECE_BEATS_W'(1);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      burst_err_r   <= head.burst_err;
      first_off_r   <= first_off;
      visits_r      <= visits;
      line_mask_r   <= line_mask;
      first_full_r  <= first_full;
      last_full_r   <= last_full;
      mid_full_r    <= mid_full;
      first_beats_r <= first_beats;
      mid_beats_r   <= mid_beats;
      last_beats_r  <= last_beats;
    end
  end

  // ==========================================================================
  // Commit hold and stream class
  // ==========================================================================

  // While a commit is pending, an address that hits a changed window in either
  // table gets no ready. The check uses the previous cycle's decode, which AXI holds.
  localparam int unsigned OFFSET_W = PA_W - MB_W;

  hly_decode_t               dec_port;
  hly_decode_t               dec_shadow;
  logic                      hold;
  mb_t                       in_mb;
  logic        [WINDOWS-1:0] in_hits_active;
  logic        [WINDOWS-1:0] in_hits_shadow;
  logic        [WINDOWS-1:0] in_first_shadow;
  logic        [WINDOWS-1:0] cacheable_flags;

  hly_win_decode u_dec_port (
      .i_table(i_win_active),
      .i_pa   (i_addr),
      .o_dec  (dec_port)
  );

  hly_win_decode u_dec_shadow (
      .i_table(i_win_shadow),
      .i_pa   (i_addr),
      .o_dec  (dec_shadow)
  );

  assign in_mb = i_addr[PA_W-1:OFFSET_W];

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      in_hits_active[w]  = i_win_active[w].en && (i_win_active[w].base <= in_mb) && (in_mb <= i_win_active[w].limit);
      in_hits_shadow[w]  = i_win_shadow[w].en && (i_win_shadow[w].base <= in_mb) && (in_mb <= i_win_shadow[w].limit);
      cacheable_flags[w] = i_win_active[w].cacheable;
    end
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      in_first_active[w] = in_hits_active[w] && ((in_hits_active & ((WINDOWS'(1) << w) - WINDOWS'(1))) == '0);
      in_first_shadow[w] = in_hits_shadow[w] && ((in_hits_shadow & ((WINDOWS'(1) << w) - WINDOWS'(1))) == '0);
    end
  end

  assign in_hit = (in_hits_active != '0);
  assign in_cacheable = ((in_first_active & cacheable_flags) != '0);
  assign hold = i_commit_pending && (((in_first_active | in_first_shadow) & i_win_changed) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r  <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      seen_r  <= i_valid && !take;
      clear_r <= !hold;
    end
  end

  // ==========================================================================
  // Window decode and translation
  // ==========================================================================

  // The winner found at the handshake travels with the address. A swap before the
  // decode only changes windows with nothing in the slice, so the decode matches.
  hly_decode_t               dec_pick;
  mb_t                       addr_mb;
  (* keep *)
  mb_t         [WINDOWS-1:0] moved;
  mb_t                       moved_pick;
  pa_t                       pa;
  logic        [WINDOWS-1:0] ring_flags;

  // Every window's sum is formed beside the pick and kept, so no adder follows the
  // pick. Synthesis would otherwise share one adder behind it.
  assign addr_mb = head.addr[PA_W-1:OFFSET_W];

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      moved[w]      = addr_mb + i_win_active[w].remap - i_win_active[w].base;
      ring_flags[w] = i_ring_overwrite[i_win_active[w].ring];
    end
    moved_pick = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      moved_pick |= head.win_hot[w] ? moved[w] : '0;
    end
  end

  assign pa = (head.win_hot != '0) ? {moved_pick, head.addr[OFFSET_W-1:0]} : head.addr;

  always_comb begin
    dec_pick     = '0;
    dec_pick.hit = (head.win_hot != '0);
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (head.win_hot[w]) begin
        dec_pick.idx = win_idx_t'(w);
        dec_pick.win = i_win_active[w];
      end
    end
    dec_pick.pa = pa;
  end

  logic unused_decode;
  assign unused_decode = ^{dec_shadow, dec_port, dec_r.pa, spare, last_beat[SPAN_W-1:PAGE_OFF_W]};

  always_ff @(posedge i_clk) begin
    if (capture) begin
      dec_r            <= dec_pick;
      page_r           <= pa[PA_W-1:PAGE_OFF_W];
      ring_overwrite_r <= ((head.win_hot & ring_flags) != '0);
    end
  end

  assign o_busy_slice = (head_valid ? head.win_hot : '0) | (spare_valid ? spare.win_hot : '0);
  assign o_busy_valid = vld_r && dec_r.hit;
  assign o_busy_win   = dec_r.idx;

  // ==========================================================================
  // Accepted transaction
  // ==========================================================================

  always_comb begin
    o_txn             = '0;
    o_txn.id          = id_r;
    o_txn.addr        = addr_r;
    o_txn.len         = len_r;
    o_txn.size        = size_r;
    o_txn.burst       = burst_r;
    o_txn.err         = !dec_r.hit ? RESP_DECERR : (burst_err_r ? RESP_SLVERR : RESP_OKAY);
    o_txn.hit         = dec_r.hit;
    o_txn.win         = dec_r.idx;
    o_txn.uncached    = !dec_r.win.cacheable;
    o_txn.bypass      = (dec_r.win.mode == MODE_BYPASS);
    o_txn.consume     = dec_r.win.discard && (dec_r.win.mode != MODE_BYPASS) && !ring_overwrite_r;
    o_txn.part        = dec_r.win.part;
    o_txn.iso         = dec_r.win.iso;
    o_txn.page        = page_r;
    o_txn.first_off   = first_off_r;
    o_txn.visits      = visits_r;
    o_txn.line_mask   = line_mask_r;
    o_txn.first_full  = first_full_r;
    o_txn.last_full   = last_full_r;
    o_txn.mid_full    = mid_full_r;
    o_txn.first_beats = first_beats_r;
    o_txn.mid_beats   = mid_beats_r;
    o_txn.last_beats  = last_beats_r;

    case (user_r)
      HINT_TEMPORAL:    o_txn.nt = 1'b0;
      HINT_NONTEMPORAL: o_txn.nt = 1'b1;
      default:          o_txn.nt = dec_r.win.nt;
    endcase
  end

  // ==========================================================================
  // Error report
  // ==========================================================================

  assign err_vld_nxt = (accept && txn_err) || (err_vld_r && !i_err_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_vld_r <= 1'b0;
    end else begin
      err_vld_r <= err_vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && txn_err) begin
      err_r.cause <= !dec_r.hit ? ERR_DECERR : ERR_BURST;
      err_r.src   <= ERR_SRC_W'(ERR_SRC);
      err_r.addr  <= addr_r;
    end
  end

  assign o_err_valid = err_vld_r;
  assign o_err       = err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_ready_before_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_ready);

  a_accept_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> vld_r);

  // Commit hold
  a_no_take_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_pending && $past(
      i_commit_pending
  ) && $past(
      i_valid
  ) && $past(
      hold
  ) && !$past(
      take
  ) |-> !take);

  a_port_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      in_first_active == (dec_port.hit ? (WINDOWS'(1) << dec_port.idx) : '0) &&
      in_first_shadow == (dec_shadow.hit ? (WINDOWS'(1) << dec_shadow.idx) : '0));

  // Busy windows unchanged
  a_class_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |->
      head.unc == (dec_pick.hit && !dec_pick.win.cacheable && !head.burst_err));

  a_class_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_r |->
      unc_r == (o_txn.uncached && (o_txn.err == RESP_OKAY)));

  a_translation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |->
      pa == (dec_pick.hit ?
             {addr_mb + dec_pick.win.remap - dec_pick.win.base, head.addr[OFFSET_W-1:0]} :
             head.addr));

  a_winner_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> $onehot0(head.win_hot));

  a_decode_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_r && !capture |=> $stable(dec_r));

  a_err_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && txn_err |-> !err_vld_r);

  a_visits_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_txn.visits != '0);

  a_beats_fit_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !txn_err |-> (o_txn.first_beats != '0) && (o_txn.first_beats <= PIECE_BEATS_W'(LINE_BYTES)));
`endif

endmodule
