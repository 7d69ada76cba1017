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
    input  logic                      i_valid,
    output logic                      o_ready,
    input  axi_id_t                   i_id,
    input  pa_t                       i_addr,
    input  logic    [            7:0] i_len,
    input  logic    [            2:0] i_size,
    input  logic    [            1:0] i_burst,
    input  logic    [HOST_USER_W-1:0] i_user,

    // Windows and settings
    input hly_win_table_t               i_win_active,
    input hly_win_table_t               i_win_shadow,
    input logic           [WINDOWS-1:0] i_win_changed,
    input logic                         i_commit_pending,
    input logic           [  RINGS-1:0] i_ring_overwrite,

    // Accepted transaction
    output logic          o_valid,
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
  // Held address phase
  // ==========================================================================

  logic                              vld_r;
  logic                              vld_nxt;
  axi_id_t                           id_r;
  pa_t                               addr_r;
  logic        [                7:0] len_r;
  logic        [                2:0] size_r;
  logic        [                1:0] burst_r;
  logic        [    HOST_USER_W-1:0] user_r;

  // Burst shape, worked out at capture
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

  // Decode of the handshake cycle, and the commit check of the presented address
  hly_decode_t                       dec_r;
  logic        [PA_W-PAGE_OFF_W-1:0] page_r;
  logic                              ring_overwrite_r;
  logic                              seen_r;
  logic                              clear_r;

  logic                              capture;
  logic                              accept;
  logic                              txn_err;

  logic                              err_vld_r;
  logic                              err_vld_nxt;
  hly_err_t                          err_r;

  assign txn_err = !dec_r.hit || burst_err_r;
  assign o_valid = vld_r && !(txn_err && err_vld_r);
  assign accept  = o_valid && i_ready;
  assign o_ready = i_enable && (!vld_r || accept) && (!i_commit_pending || (seen_r && clear_r));
  assign capture = i_valid && o_ready;
  assign vld_nxt = capture || (vld_r && !accept);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= 1'b0;
    end else begin
      vld_r <= vld_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      id_r    <= i_id;
      addr_r  <= i_addr;
      len_r   <= i_len;
      size_r  <= i_size;
      burst_r <= i_burst;
      user_r  <= i_user;
    end
  end

  // ==========================================================================
  // Burst checks and line visits
  // ==========================================================================

  span_t                         bytes;
  span_t                         total;
  span_t                         start;
  span_t                         end_excl;
  span_t                         last_beat;
  logic                          size_err;
  logic                          wrap_len_ok;
  logic                          wrap_aligned;
  logic                          line_aligned;
  logic                          burst_err;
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
    bytes        = span_t'(1) << i_size;
    total        = (span_t'(i_len) + span_t'(1)) << i_size;
    start        = span_t'(i_addr[PAGE_OFF_W-1:0]) & ~(bytes - span_t'(1));
    end_excl     = start + total;
    last_beat    = end_excl - bytes;
    size_err     = (i_size > 3'(MAX_SIZE));
    wrap_len_ok  = (i_len == 8'd1) || (i_len == 8'd3) || (i_len == 8'd7) || (i_len == 8'd15);
    wrap_aligned = (span_t'(i_addr[PAGE_OFF_W-1:0]) & (bytes - span_t'(1))) == '0;
    line_aligned = (i_addr[LINE_OFF_W-1:0] == '0);
    span_lines   = (LINE_IDX_W + 1)'(total >> LINE_OFF_W);

    burst_err    = size_err;
    case (i_burst)
      BURST_INCR:  burst_err = burst_err || (end_excl > span_t'(1 << PAGE_OFF_W));
      BURST_WRAP:  burst_err = burst_err || !wrap_len_ok || !wrap_aligned;
      BURST_FIXED: burst_err = burst_err;
      default:     burst_err = 1'b1;
    endcase

    mid_beats   = PIECE_BEATS_W'(LINE_BYTES >> i_size);
    first_off   = i_addr[PAGE_OFF_W-1:0];
    visits      = VISIT_W'(1);
    line_mask   = '0;
    first_full  = 1'b0;
    last_full   = 1'b0;
    mid_full    = 1'b0;
    first_beats = PIECE_BEATS_W'(1);
    last_beats  = PIECE_BEATS_W'(1);

    case (i_burst)
      BURST_INCR: begin
        visits = VISIT_W'(last_beat[PAGE_OFF_W-1:LINE_OFF_W]) -
                 VISIT_W'(i_addr[PAGE_OFF_W-1:LINE_OFF_W]) + VISIT_W'(1);
        line_mask = '1;
        mid_full = 1'b1;
        first_full = line_aligned && ((visits != VISIT_W'(1)) || (end_excl[LINE_OFF_W-1:0] == '0));
        last_full = (end_excl[LINE_OFF_W-1:0] == '0) && ((visits != VISIT_W'(1)) || line_aligned);
        if (visits == VISIT_W'(1)) begin
          first_beats = PIECE_BEATS_W'(i_len) + PIECE_BEATS_W'(1);
        end else begin
          first_beats = PIECE_BEATS_W'((span_t'(LINE_BYTES) - span_t'(start[LINE_OFF_W-1:0])) >> i_size);
        end
        last_beats = PIECE_BEATS_W'(last_beat[LINE_OFF_W-1:0] >> i_size) + PIECE_BEATS_W'(1);
      end

      BURST_WRAP: begin
        mid_full = 1'b1;
        if (total <= span_t'(LINE_BYTES)) begin
          // A wrap inside one line is sent from its boundary, so its piece stays in the line
          first_off   = i_addr[PAGE_OFF_W-1:0] & ~page_off_t'(total - span_t'(1));
          first_full  = (total == span_t'(LINE_BYTES));
          last_full   = first_full;
          first_beats = PIECE_BEATS_W'(i_len) + PIECE_BEATS_W'(1);
        end else begin
          line_mask  = line_idx_t'(span_lines - 1'b1);
          visits     = VISIT_W'(span_lines) + VISIT_W'(!line_aligned);
          first_full = line_aligned;
          last_full  = line_aligned;
          if (line_aligned) begin
            first_beats = mid_beats;
            last_beats  = mid_beats;
          end else begin
            first_beats = PIECE_BEATS_W'((span_t'(LINE_BYTES) - span_t'(i_addr[LINE_OFF_W-1:0])) >> i_size);
            last_beats = PIECE_BEATS_W'(span_t'(i_addr[LINE_OFF_W-1:0]) >> i_size);
          end
        end
      end

      // FIXED: every beat is its own line access
      default: begin
        visits    = VISIT_W'(i_len) + VISIT_W'(1);
        mid_beats = PIECE_BEATS_W'(1);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      burst_err_r   <= burst_err;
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
  // Window decode and commit hold
  // ==========================================================================

  // The presented address is decoded every cycle. While a commit is pending,
  // an address that hits a changed window under either table gets no ready.
  // The check uses the previous cycle's decode, which AXI keeps valid because
  // the address cannot change before its handshake, so only the cycle after a
  // COMMIT write can take such an address. A taken transaction keeps the
  // decode of its handshake cycle and counts as in flight from the next cycle.
  localparam int unsigned OFFSET_W = PA_W - MB_W;

  hly_decode_t               dec_active;
  hly_decode_t               dec_shadow;
  logic                      hold;
  mb_t                       addr_mb;
  (* keep *)
  mb_t         [WINDOWS-1:0] moved;
  mb_t                       moved_pick;
  pa_t                       pa;
  logic        [WINDOWS-1:0] hits_active;
  logic        [WINDOWS-1:0] hits_shadow;
  logic        [WINDOWS-1:0] first_active;
  logic        [WINDOWS-1:0] first_shadow;
  logic        [WINDOWS-1:0] ring_flags;

  hly_win_decode u_dec_active (
      .i_table(i_win_active),
      .i_pa   (i_addr),
      .o_dec  (dec_active)
  );

  hly_win_decode u_dec_shadow (
      .i_table(i_win_shadow),
      .i_pa   (i_addr),
      .o_dec  (dec_shadow)
  );

  // Every window's translation is summed beside the compares, and the
  // winner only picks one, so no adder follows the compare chain. The sums
  // are kept, because synthesis would otherwise share one adder behind the
  // pick.
  assign addr_mb = i_addr[PA_W-1:OFFSET_W];

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      moved[w] = addr_mb + i_win_active[w].remap - i_win_active[w].base;
    end
  end

  // The winning window as a one-hot vector from compares of this module's
  // own, so the hold, the translation and the ring flag are picked by
  // AND-OR, with no index encoded and decoded between. The decode units give
  // the same winner, which the assertions check.
  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      hits_active[w] = i_win_active[w].en && (i_win_active[w].base <= addr_mb) &&
          (addr_mb <= i_win_active[w].limit);
      hits_shadow[w] = i_win_shadow[w].en && (i_win_shadow[w].base <= addr_mb) &&
          (addr_mb <= i_win_shadow[w].limit);
      ring_flags[w] = i_ring_overwrite[i_win_active[w].ring];
    end
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      first_active[w] = hits_active[w] && ((hits_active & ((WINDOWS'(1) << w) - WINDOWS'(1))) == '0);
      first_shadow[w] = hits_shadow[w] && ((hits_shadow & ((WINDOWS'(1) << w) - WINDOWS'(1))) == '0);
    end
    moved_pick = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      moved_pick |= first_active[w] ? moved[w] : '0;
    end
  end

  assign pa = (hits_active != '0) ? {moved_pick, i_addr[OFFSET_W-1:0]} : i_addr;

  logic unused_decode;
  assign unused_decode = ^{dec_shadow.win, dec_shadow.pa, dec_active.pa, dec_r.pa,
                           last_beat[SPAN_W-1:PAGE_OFF_W]};

  assign hold = i_commit_pending && (((first_active | first_shadow) & i_win_changed) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r  <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      seen_r  <= i_valid && !capture;
      clear_r <= !hold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      dec_r            <= dec_active;
      page_r           <= pa[PA_W-1:PAGE_OFF_W];
      ring_overwrite_r <= ((first_active & ring_flags) != '0);
    end
  end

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

  // Past the first pending cycle, nothing that hits a changed window is taken
  a_no_capture_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_pending && $past(
      i_commit_pending
  ) && $past(
      i_valid
  ) && $past(
      hold
  ) && !$past(
      capture
  ) |-> !capture);

  a_local_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |->
      first_active == (dec_active.hit ? (WINDOWS'(1) << dec_active.idx) : '0) &&
      first_shadow == (dec_shadow.hit ? (WINDOWS'(1) << dec_shadow.idx) : '0));

  a_translation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> pa == dec_active.pa);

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
