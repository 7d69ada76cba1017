// ============================================================================
// hly_host_ax.sv : address channel decode, checks and commit wait
// ============================================================================

module hly_host_ax
  import hly_pkg::*;
  import hly_host_pkg::*;
#(
    parameter int unsigned ERR_SRC = 0,
    parameter bit          STREAM  = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_take_ok,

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
    input hly_shadow_t                  i_win_shadow,
    input logic           [WINDOWS-1:0] i_win_changed,
    input logic                         i_commit_pending,
    input logic           [  RINGS-1:0] i_ring_overwrite,

    // Uncached stream position
    input  unc_seq_t i_mark,
    output unc_seq_t o_mark,
    output ax_wait_t o_unc_waiting,

    // Accepted transaction
    output logic          o_valid,
    output logic          o_busy_all,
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
  localparam int unsigned OFFSET_W = PA_W - MB_W;

  typedef logic [SPAN_W-1:0] span_t;

  // Lowest-numbered window that holds a MiB
  function automatic win_mask_t first_hit(hly_shadow_t windows, mb_t mb);
    win_mask_t hits;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      hits[w] = windows[w].en && (windows[w].base <= mb) && (mb <= windows[w].limit);
    end
    return hits & (~hits + WINDOWS'(1));
  endfunction

  // Burst rules of the address phase
  function automatic logic burst_error(page_off_t offset, axi_len_t len, axi_size_t size, axi_burst_t burst);
    span_t bytes;
    span_t end_excl;
    logic  wrap_ok;
    logic  error;
    bytes    = span_t'(1) << size;
    end_excl = (span_t'(offset) & ~(bytes - span_t'(1))) + ((span_t'(len) + span_t'(1)) << size);
    wrap_ok  = ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15)) &&
               ((span_t'(offset) & (bytes - span_t'(1))) == '0);
    error    = (size > AXI_SIZE_W'(MAX_SIZE));
    case (burst)
      BURST_INCR:  error = error || (end_excl > span_t'(1 << PAGE_OFF_W));
      BURST_WRAP:  error = error || !wrap_ok;
      BURST_FIXED: error = error;
      default:     error = 1'b1;
    endcase
    return error;
  endfunction

  // ==========================================================================
  // Commit epoch
  // ==========================================================================

  // The epoch flips the cycle after a commit ends. An entry taken while that
  // commit was pending is fresh only until then, so a later commit counts it.
  logic pending_r;
  logic epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      epoch_r   <= 1'b0;
    end else begin
      pending_r <= i_commit_pending;
      epoch_r   <= epoch_r ^ (pending_r && !i_commit_pending);
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================

  // The address pins reach only this register and the commit check below.
  // Ready comes from flops, and every decode works on the register's head.
  logic         take;
  logic         skid_ready;
  hly_host_ax_t in_phase;
  logic         head_valid;
  hly_host_ax_t head;
  logic         head_ready;
  logic         spare_valid;
  hly_host_ax_t spare;
  logic         head_fresh;
  logic         spare_fresh;
  logic         clear_r;

  assign o_ready = i_enable && i_take_ok && skid_ready && (!i_commit_pending || clear_r);
  assign take    = i_valid && o_ready;

  always_comb begin
    in_phase       = '0;
    in_phase.id    = i_id;
    in_phase.addr  = i_addr;
    in_phase.len   = i_len;
    in_phase.size  = i_size;
    in_phase.burst = i_burst;
    in_phase.user  = i_user;
    in_phase.mark  = i_mark;
    in_phase.late  = i_commit_pending;
    in_phase.epoch = epoch_r;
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

  assign head_fresh  = head.late && (head.epoch == epoch_r);
  assign spare_fresh = spare.late && (spare.epoch == epoch_r);

  // ==========================================================================
  // Commit check at the port
  // ==========================================================================

  // While a commit is pending, a waiting address is decoded from a copy taken
  // a cycle after it appeared, which AXI keeps equal to the pins, and ready
  // follows a cycle later. Only a check made under the pending commit counts,
  // because the changed mask is not valid before.
  mb_t       probe_mb_r;
  logic      probe_seen_r;
  win_mask_t probe_active;
  win_mask_t probe_shadow;
  logic      probe_changed;

  always_ff @(posedge i_clk) begin
    probe_mb_r <= i_addr[PA_W-1:OFFSET_W];
  end

  assign probe_active  = first_hit(shadow_of(i_win_active), probe_mb_r);
  assign probe_shadow  = first_hit(i_win_shadow, probe_mb_r);
  assign probe_changed = (((probe_active | probe_shadow) & i_win_changed) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_seen_r <= 1'b0;
      clear_r      <= 1'b0;
    end else begin
      probe_seen_r <= i_valid && !take;
      clear_r      <= i_commit_pending && probe_seen_r && !take && !probe_changed;
    end
  end

  // ==========================================================================
  // Head decode
  // ==========================================================================

  mb_t       head_mb;
  win_mask_t first_active;
  win_mask_t cacheable_flags;
  logic      head_hit;
  logic      head_burst_err;
  logic      head_unc;

  assign head_mb = head.addr[PA_W-1:OFFSET_W];

  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      cacheable_flags[w] = i_win_active[w].cacheable;
    end
  end

  assign first_active   = first_hit(shadow_of(i_win_active), head_mb);
  assign head_hit       = (first_active != '0);
  assign head_burst_err = burst_error(head.addr[PAGE_OFF_W-1:0], head.len, head.size, head.burst);
  assign head_unc       = head_hit && ((first_active & cacheable_flags) == '0) && !head_burst_err;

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
      unc_r   <= head_unc;
      mark_r  <= head.mark;
    end
  end

  assign o_mark = mark_r;

  // ==========================================================================
  // Uncached reads in the register
  // ==========================================================================

  // The stream position needs the class of every entry taken before a write
  // piece, so the spare is decoded as well on the read channel
  logic spare_unc;

  if (STREAM) begin : g_spare_class
    hly_decode_t dec_spare;
    logic        unused_spare_dec;

    hly_win_decode u_dec_spare (
        .i_table(i_win_active),
        .i_pa   (spare.addr),
        .o_dec  (dec_spare)
    );

    assign spare_unc = dec_spare.hit && !dec_spare.win.cacheable &&
                       !burst_error(spare.addr[PAGE_OFF_W-1:0], spare.len, spare.size, spare.burst);
    assign unused_spare_dec = ^{dec_spare.idx, dec_spare.pa, dec_spare.win};
  end else begin : g_no_spare_class
    assign spare_unc = 1'b0;
  end

  assign o_unc_waiting = ax_wait_t'(vld_r && unc_r && !accept) + ax_wait_t'(head_valid && head_unc) +
                         ax_wait_t'(spare_valid && spare_unc);

  // ==========================================================================
  // Burst shape and line visits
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
      burst_err_r   <= head_burst_err;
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
  // Window pick and translation
  // ==========================================================================

  hly_decode_t               dec_pick;
  mb_t                       moved_pick;
  pa_t                       pa;
  logic        [WINDOWS-1:0] ring_flags;
  (* keep *)
  mb_t         [WINDOWS-1:0] moved;

  // Every window's sum is formed beside the decode and kept, so no adder
  // follows the pick. Synthesis would otherwise share one adder behind it.
  always_comb begin
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      moved[w]      = head_mb + i_win_active[w].remap - i_win_active[w].base;
      ring_flags[w] = i_ring_overwrite[i_win_active[w].ring];
    end
    moved_pick = '0;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      moved_pick |= first_active[w] ? moved[w] : '0;
    end
  end

  assign pa = head_hit ? {moved_pick, head.addr[OFFSET_W-1:0]} : head.addr;

  always_comb begin
    dec_pick     = '0;
    dec_pick.hit = head_hit;
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      if (first_active[w]) begin
        dec_pick.idx = win_idx_t'(w);
        dec_pick.win = i_win_active[w];
      end
    end
    dec_pick.pa = pa;
  end

  logic unused_decode;
  assign unused_decode = ^{dec_r.pa, spare, last_beat[SPAN_W-1:PAGE_OFF_W]};

  always_ff @(posedge i_clk) begin
    if (capture) begin
      dec_r            <= dec_pick;
      page_r           <= pa[PA_W-1:PAGE_OFF_W];
      ring_overwrite_r <= ((first_active & ring_flags) != '0);
    end
  end

  assign o_busy_all   = (head_valid && !head_fresh) || (spare_valid && !spare_fresh);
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

  // Input register
  a_ready_from_flop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (i_enable && i_take_ok && !spare_valid && (!i_commit_pending || clear_r)));

  a_take_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take ##1 $past(i_rst_n) |->
      head_valid && (spare_valid ? (spare.addr == $past(i_addr)) : (head.addr == $past(i_addr))));

  a_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid && !capture ##1 $past(i_rst_n) |-> head_valid && $stable(head));

  a_accept_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> vld_r);

  // Commit check
  a_take_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_commit_pending |-> clear_r);

  a_probe_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |->
      i_valid && (i_addr[PA_W-1:OFFSET_W] == probe_mb_r));

  a_fresh_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid && head_fresh |-> i_commit_pending || pending_r);

  a_counted_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_valid && !head_fresh) || (spare_valid && !spare_fresh) |-> o_busy_all);

  a_counted_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid && !spare_fresh |-> !head_fresh);

  a_fresh_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture && head_fresh && i_commit_pending |->
      ((first_active | first_hit(i_win_shadow, head_mb)) & i_win_changed) == '0);

  a_counted_table_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && head_valid && !head_fresh && $past(head_valid) |-> $stable(i_win_active));

  a_decoded_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture && dec_pick.hit ##1 $past(i_rst_n) |->
      o_busy_valid && (o_busy_win == $past(dec_pick.idx)));

  // Decode and translation
  a_first_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |->
      $onehot0(first_active) && (!head_hit || i_win_active[dec_pick.idx].en));

  a_class_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_r |->
      unc_r == (o_txn.uncached && (o_txn.err == RESP_OKAY)));

  a_translation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |->
      pa == (dec_pick.hit ?
             {head_mb + dec_pick.win.remap - dec_pick.win.base, head.addr[OFFSET_W-1:0]} :
             head.addr));

  a_decode_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r && !capture ##1 $past(i_rst_n) |-> $stable(dec_r));

  a_err_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && txn_err |-> !err_vld_r);

  a_visits_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_txn.visits != '0);

  a_beats_fit_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !txn_err |-> (o_txn.first_beats != '0) && (o_txn.first_beats <= PIECE_BEATS_W'(LINE_BYTES)));
`endif

endmodule
