// ============================================================================
// hly_stash_track.sv : per-channel burst sequence tracker
// ============================================================================

module hly_stash_track
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned CHANNEL_COUNT = PORT_CHANNELS,
    parameter int unsigned WINDOW        = 64,
    parameter int unsigned SEQ_WIDTH     = SEQ_BITS
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  hly_chan_cfg_t  [CHANNEL_COUNT-1:0]            i_chan,
    input  logic                                          i_valid,
    input  hly_track_req_t                                i_req,
    output logic                                          o_ready,
    output logic                                          o_valid,
    output hly_track_res_t                                o_res,
    input  logic                                          i_ready,
    output logic           [CHANNEL_COUNT-1:0][SEQ_W-1:0] o_expect
);

  localparam int unsigned POS_W = $clog2(WINDOW);
  localparam int unsigned SPAN = 2 * WINDOW;
  localparam int unsigned CH_IDX_W = $clog2(CHANNEL_COUNT);
  localparam int unsigned GROUP = (WINDOW < 8) ? WINDOW : 8;
  localparam int unsigned GROUPS = WINDOW / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned RESULT_PTR_W = $clog2(RESULT_DEPTH);
  localparam int unsigned FILL_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(RESULT_DEPTH + 4 + 1);

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [WINDOW-1:0] map_t;
  typedef logic [SPAN-1:0] span_t;
  typedef logic [POS_W:0] step_t;
  typedef logic [CH_IDX_W-1:0] ch_idx_t;
  typedef logic [GROUP_W-1:0] group_count_t;
  typedef logic [RESULT_PTR_W-1:0] result_ptr_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [HELD_W-1:0] held_t;

  // Map bit i stands for E+i and history bit i for E-WINDOW+i. Both halves
  // are kept as one vector, history low, so an advance is one right shift.
  seq_t           [CHANNEL_COUNT-1:0] expect_r;
  seq_t           [CHANNEL_COUNT-1:0] expect_nxt;
  span_t          [CHANNEL_COUNT-1:0] seen_r;
  span_t          [CHANNEL_COUNT-1:0] seen_nxt;
  logic           [CHANNEL_COUNT-1:0] enable_r;
  logic           [CHANNEL_COUNT-1:0] load;

  // Request stage
  logic                               take;
  logic                               a_valid_r;
  ch_idx_t                            a_ch_r;
  seq_t                               a_seq_r;
  hly_drop_e                          a_fault_r;

  seq_t                               a_expect;
  span_t                              a_seen;
  seq_t                               a_diff;
  logic                               a_in_map;
  logic                               a_in_history;
  logic                               a_received;
  map_t                               a_open_above;
  step_t                              a_first_open;
  hly_class_e                         a_cls;
  hly_drop_e                          a_drop;

  // Update stage
  logic                               b_valid_r;
  ch_idx_t                            b_ch_r;
  hly_class_e                         b_cls_r;
  hly_drop_e                          b_drop_r;
  seq_t                               b_diff_r;
  step_t                              b_first_open_r;
  seq_t                               b_expect_r;
  span_t                              b_seen_r;
  seq_t                               b_rebase_r;

  logic                               b_update;
  logic                               b_gap;
  logic                               b_far;
  logic                               b_clear;
  logic                               b_head;
  step_t                              b_advance;
  step_t                              b_mark;
  seq_t                               b_expect_nxt;
  span_t                              b_seen_nxt;
  map_t                               b_passed_mask;
  map_t                               b_passed_seen;
  group_count_t   [       GROUPS-1:0] b_group_count;
  seq_t                               b_passed;

  // Count stage
  logic                               c_valid_r;
  hly_class_e                         c_cls_r;
  hly_drop_e                          c_drop_r;
  group_count_t   [       GROUPS-1:0] c_group_count_r;
  seq_t                               c_passed_r;
  step_t                              c_marked;

  // Loss stage
  logic                               d_valid_r;
  hly_class_e                         d_cls_r;
  hly_drop_e                          d_drop_r;
  step_t                              d_marked_r;
  seq_t                               d_passed_r;
  seq_t                               d_lost;
  hly_track_res_t                     d_res;

  // Result queue
  hly_track_res_t [ RESULT_DEPTH-1:0] result_r;
  result_ptr_t                        result_wr_r;
  result_ptr_t                        result_rd_r;
  fill_t                              result_fill_r;
  logic                               result_pop;
  held_t                              in_flight;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Lowest set bit as a log-depth tree, WINDOW when none is set
  function automatic step_t first_set(map_t bits);
    map_t                         found;
    logic [WINDOW-1:0][POS_W-1:0] index;
    for (int unsigned n = 0; n < WINDOW; n++) begin
      found[n] = bits[n];
      index[n] = '0;
    end
    for (int unsigned level = 0; level < POS_W; level++) begin
      for (int unsigned n = 0; n < (WINDOW >> (level + 1)); n++) begin
        index[n] = found[2*n] ? index[2*n] : (index[2*n+1] | POS_W'(1 << level));
        found[n] = found[2*n] | found[2*n+1];
      end
    end
    return found[0] ? {1'b0, index[0]} : step_t'(WINDOW);
  endfunction

  // Map positions above
  function automatic map_t above(logic [POS_W-1:0] pos);
    return (map_t'('1) << pos) << 1;
  endfunction

  function automatic group_count_t count_ones(logic [GROUP-1:0] bits);
    group_count_t total;
    total = '0;
    for (int unsigned n = 0; n < GROUP; n++) begin
      total = total + group_count_t'(bits[n]);
    end
    return total;
  endfunction

  // ==========================================================================
  // Channel loads
  // ==========================================================================

  always_comb begin
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      load[c] = (i_chan[c].en && !enable_r[c]) || i_chan[c].resync;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
        enable_r[c] <= i_chan[c].en;
      end
    end
  end

  // ==========================================================================
  // Request stage
  // ==========================================================================

  // A request is taken only while the request stage is empty, so the update
  // of one request is written before the next one reads its channel.
  assign in_flight = held_t'(b_valid_r) + held_t'(c_valid_r) + held_t'(d_valid_r);
  assign o_ready   = !a_valid_r && (in_flight + held_t'(result_fill_r) < held_t'(RESULT_DEPTH));
  assign take      = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      a_ch_r    <= i_req.channel[CH_IDX_W-1:0];
      a_seq_r   <= i_req.seq[SEQ_WIDTH-1:0];
      a_fault_r <= i_req.fault;
    end
  end

  // Same-cycle load first
  assign a_expect     = load[a_ch_r] ? i_chan[a_ch_r].start_seq[SEQ_WIDTH-1:0] : expect_r[a_ch_r];
  assign a_seen       = load[a_ch_r] ? '0 : seen_r[a_ch_r];

  assign a_diff       = a_seq_r - a_expect;
  assign a_in_map     = (a_diff[SEQ_WIDTH-1:POS_W] == '0);
  assign a_in_history = (a_diff[SEQ_WIDTH-1:POS_W] == '1);
  assign a_received   = a_seen[{~a_diff[POS_W], a_diff[POS_W-1:0]}];

  // First open position above request
  assign a_open_above = ~a_seen[SPAN-1:WINDOW] & above(a_diff[POS_W-1:0]);
  assign a_first_open = first_set(a_open_above);

  always_comb begin
    if (a_fault_r != DROP_NONE) begin
      a_cls  = CLASS_CORRUPT;
      a_drop = a_fault_r;
    end else if ((a_in_map || a_in_history) && a_received) begin
      a_cls  = CLASS_DUP;
      a_drop = DROP_DUP;
    end else if (a_in_map) begin
      a_cls  = CLASS_GOOD;
      a_drop = DROP_NONE;
    end else if (!a_diff[SEQ_WIDTH-1]) begin
      a_cls  = CLASS_GAP;
      a_drop = DROP_NONE;
    end else begin
      a_cls  = CLASS_LATE;
      a_drop = DROP_LATE;
    end
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      b_ch_r         <= a_ch_r;
      b_cls_r        <= a_cls;
      b_drop_r       <= a_drop;
      b_diff_r       <= a_diff;
      b_first_open_r <= a_first_open;
      b_expect_r     <= a_expect;
      b_seen_r       <= a_seen;
      b_rebase_r     <= a_seq_r - seq_t'(WINDOW - 1);
    end
  end

  // A gap moves E to S-(WINDOW-1) after passing over b_passed sequences. A
  // far gap passes the whole map, so E lands there. A near gap continues to
  // the first open position of the old map at or above the new E. A head
  // (S equal to E, which is always open) continues to the first open
  // position above it. Other good bursts leave E in place. A gap of exactly
  // WINDOW over a full map also passes S, hence the extra step.
  assign b_update = b_valid_r && (b_cls_r == CLASS_GOOD || b_cls_r == CLASS_GAP);
  assign b_gap    = (b_cls_r == CLASS_GAP);
  assign b_far    = b_gap && (b_diff_r >= seq_t'(2 * WINDOW - 1));
  assign b_clear  = b_gap && (b_diff_r >= seq_t'(3 * WINDOW - 1));
  assign b_head   = (b_diff_r[POS_W-1:0] == '0);
  assign b_passed = b_diff_r - seq_t'(WINDOW - 1);

  always_comb begin
    if (b_far) begin
      b_advance = b_passed[POS_W:0];
    end else if (b_gap) begin
      b_advance = b_first_open_r + step_t'(b_head && b_first_open_r == step_t'(WINDOW));
    end else if (b_head) begin
      b_advance = b_first_open_r;
    end else begin
      b_advance = '0;
    end
  end

  // S lands at WINDOW + d - advance in the new vector, which always lies
  // inside it, so the sum is taken modulo SPAN.
  assign b_mark        = step_t'(WINDOW) + b_diff_r[POS_W:0] - b_advance;
  assign b_expect_nxt  = b_far ? b_rebase_r : b_expect_r + seq_t'(b_advance);
  assign b_seen_nxt    = (b_clear ? '0 : (b_seen_r >> b_advance)) | (span_t'(1) << b_mark);

  // Marked positions a gap passes
  assign b_passed_mask = b_far ? '1 : ~above(b_diff_r[POS_W-1:0]);
  assign b_passed_seen = b_gap ? (b_seen_r[SPAN-1:WINDOW] & b_passed_mask) : '0;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      b_group_count[g] = count_ones(b_passed_seen[g*GROUP+:GROUP]);
    end
  end

  // ==========================================================================
  // Channel state
  // ==========================================================================

  // A load wins over an update in the same cycle, because the update was
  // classified before the register write.
  always_comb begin
    expect_nxt = expect_r;
    seen_nxt   = seen_r;
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      if (load[c]) begin
        expect_nxt[c] = i_chan[c].start_seq[SEQ_WIDTH-1:0];
        seen_nxt[c]   = '0;
      end else if (b_update && b_ch_r == ch_idx_t'(c)) begin
        expect_nxt[c] = b_expect_nxt;
        seen_nxt[c]   = b_seen_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_r <= '0;
      seen_r   <= '0;
    end else begin
      expect_r <= expect_nxt;
      seen_r   <= seen_nxt;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      o_expect[c] = SEQ_W'(expect_r[c]);
    end
  end

  // ==========================================================================
  // Count stage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_cls_r         <= b_cls_r;
      c_drop_r        <= b_drop_r;
      c_group_count_r <= b_group_count;
      c_passed_r      <= b_gap ? b_passed : '0;
    end
  end

  always_comb begin
    c_marked = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      c_marked = c_marked + step_t'(c_group_count_r[g]);
    end
  end

  // ==========================================================================
  // Loss stage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_cls_r    <= c_cls_r;
      d_drop_r   <= c_drop_r;
      d_marked_r <= c_marked;
      d_passed_r <= c_passed_r;
    end
  end

  assign d_lost     = d_passed_r - seq_t'(d_marked_r);
  assign d_res.cls  = d_cls_r;
  assign d_res.drop = d_drop_r;
  assign d_res.lost = 32'(d_lost);

  // ==========================================================================
  // Results
  // ==========================================================================

  // Every taken request has a reserved result entry, so a push never waits
  assign result_pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_wr_r   <= '0;
      result_rd_r   <= '0;
      result_fill_r <= '0;
    end else begin
      result_wr_r   <= result_wr_r + result_ptr_t'(d_valid_r);
      result_rd_r   <= result_rd_r + result_ptr_t'(result_pop);
      result_fill_r <= result_fill_r + fill_t'(d_valid_r) - fill_t'(result_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      result_r[result_wr_r] <= d_res;
    end
  end

  assign o_valid = (result_fill_r != '0);
  assign o_res   = result_r[result_rd_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  held_t outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + held_t'(take) - held_t'(o_valid && i_ready);
    end
  end

  initial begin
    assert (WINDOW >= 2 && (WINDOW & (WINDOW - 1)) == 0)
    else $fatal(1, "hly_stash_track: WINDOW must be a power of two of at least 2");
    assert (CHANNEL_COUNT >= 2 && (CHANNEL_COUNT & (CHANNEL_COUNT - 1)) == 0)
    else $fatal(1, "hly_stash_track: CHANNEL_COUNT must be a power of two of at least 2");
    assert (SEQ_WIDTH <= SEQ_W && 3 * WINDOW < (1 << (SEQ_WIDTH - 1)))
    else $fatal(1, "hly_stash_track: SEQ_WIDTH too small for WINDOW");
  end

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready ##1 $past(i_rst_n) |-> i_valid && $stable(
      i_req
  ));

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 $past(i_rst_n) |-> o_valid && $stable(
      o_res
  ));

  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_valid_r |-> result_fill_r != fill_t'(RESULT_DEPTH) || result_pop);

  a_one_result_per_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r == held_t'(a_valid_r) + in_flight + held_t'(result_fill_r));

  a_result_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> outstanding_r != '0);

  for (genvar c = 0; c < CHANNEL_COUNT; c++) begin : g_check
    a_head_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        b_update && b_ch_r == ch_idx_t'(c) && !load[c] && i_chan[c].en
        ##1 $past(i_rst_n) |-> !seen_r[c][WINDOW]);
  end
`endif

endmodule
