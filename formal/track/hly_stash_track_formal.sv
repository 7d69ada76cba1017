// ============================================================================
// hly_stash_track_formal.sv : tracker against the classification table
// ============================================================================

module hly_stash_track_formal
  import hly_pkg::*;
  import hly_regs_pkg::*;
#(
    parameter int unsigned CHANNEL_COUNT = 2,
    parameter int unsigned WINDOW        = 4,
    parameter int unsigned SEQ_WIDTH     = 6
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input hly_chan_cfg_t  [CHANNEL_COUNT-1:0] i_chan,
    input logic                               i_valid,
    input hly_track_req_t                     i_req,
    input logic                               i_ready
);

  localparam int unsigned SPAN = 2 * WINDOW;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned RESULT_PTR_W = $clog2(RESULT_DEPTH);

  typedef logic [SEQ_WIDTH-1:0] seq_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_PTR_W:0] queue_fill_t;

  typedef struct packed {
    seq_t              lowest;
    logic [WINDOW-1:0] map;
    logic [WINDOW-1:0] history;
  } shadow_t;

  logic                                          ready;
  logic                                          result_valid;
  hly_track_res_t                                result;
  logic           [CHANNEL_COUNT-1:0][SEQ_W-1:0] expect_seq;

  logic                                          started_r = 1'b0;
  logic                                          held_valid_r;
  hly_track_req_t                                held_req_r;
  logic           [CHANNEL_COUNT-1:0]            enable_r;
  logic           [CHANNEL_COUNT-1:0]            load;

  logic                                          classify_r;
  logic                                          classified_r;
  hly_track_req_t                                classify_req_r;
  shadow_t        [CHANNEL_COUNT-1:0]            shadow_r;
  shadow_t        [CHANNEL_COUNT-1:0]            shadow_nxt;
  hly_track_res_t                                expected;

  hly_track_res_t [  QUEUE_DEPTH-1:0]            queue_r;
  queue_ptr_t                                    queue_wr_r;
  queue_ptr_t                                    queue_rd_r;
  queue_fill_t                                   queue_fill_r;
  logic                                          result_taken;

  // ==========================================================================
  // Tracker
  // ==========================================================================

  hly_stash_track #(
      .CHANNEL_COUNT(CHANNEL_COUNT),
      .WINDOW       (WINDOW),
      .SEQ_WIDTH    (SEQ_WIDTH)
  ) u_track (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_chan  (i_chan),
      .i_valid (i_valid),
      .i_req   (i_req),
      .o_ready (ready),
      .o_valid (result_valid),
      .o_res   (result),
      .i_ready (i_ready),
      .o_expect(expect_seq)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    held_valid_r <= i_valid && !ready;
    held_req_r   <= i_req;
  end

  // The proof starts in reset and stays out of it
`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == started_r);
  end
`endif

  always_comb begin
    assume (32'(i_req.channel) < CHANNEL_COUNT);
    if (held_valid_r) begin
      assume (i_valid && i_req == held_req_r);
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================

  // A load in a cycle comes before the burst classified in it, which is the
  // one taken in the cycle before.
  always_comb begin
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      load[c] = (i_chan[c].en && !enable_r[c]) || i_chan[c].resync;
    end
  end

  always_comb begin
    shadow_t                current;
    logic        [SPAN-1:0] vector;
    seq_t                   diff;
    seq_t                   passed;
    seq_t                   marked;
    int unsigned            channel;

    shadow_nxt = shadow_r;
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      if (load[c]) begin
        shadow_nxt[c].lowest  = i_chan[c].start_seq[SEQ_WIDTH-1:0];
        shadow_nxt[c].map     = '0;
        shadow_nxt[c].history = '0;
      end
    end

    channel       = 32'(classify_req_r.channel);
    current       = shadow_nxt[channel];
    diff          = seq_t'(classify_req_r.seq) - current.lowest;
    passed        = diff - seq_t'(WINDOW - 1);
    marked        = '0;
    expected.cls  = CLASS_LATE;
    expected.drop = DROP_LATE;
    expected.lost = '0;
    vector        = {current.map, current.history};

    if (classify_req_r.fault != DROP_NONE) begin
      expected.cls  = CLASS_CORRUPT;
      expected.drop = classify_req_r.fault;
    end else if ($signed(diff) >= 0 && $signed(diff) < $signed(SEQ_WIDTH'(WINDOW))) begin
      if (current.map[diff]) begin
        expected.cls  = CLASS_DUP;
        expected.drop = DROP_DUP;
      end else begin
        expected.cls = CLASS_GOOD;
        expected.drop = DROP_NONE;
        vector[WINDOW+diff] = 1'b1;
        for (int unsigned step = 0; step < WINDOW; step++) begin
          if (vector[WINDOW]) begin
            vector         = vector >> 1;
            current.lowest = current.lowest + 1'b1;
          end
        end
      end
    end else if ($signed(diff) < 0 && $signed(diff) >= -$signed(SEQ_WIDTH'(WINDOW))) begin
      if (current.history[diff+seq_t'(WINDOW)]) begin
        expected.cls  = CLASS_DUP;
        expected.drop = DROP_DUP;
      end
    end else if ($signed(diff) >= $signed(SEQ_WIDTH'(WINDOW))) begin
      expected.cls  = CLASS_GAP;
      expected.drop = DROP_NONE;
      for (int unsigned i = 0; i < WINDOW; i++) begin
        if (seq_t'(i) < passed && current.map[i]) begin
          marked = marked + 1'b1;
        end
      end
      expected.lost  = 32'(passed - marked);
      vector         = (passed >= seq_t'(SPAN)) ? '0 : (vector >> passed);
      current.lowest = current.lowest + passed;
      vector[SPAN-1] = 1'b1;
      for (int unsigned step = 0; step < WINDOW; step++) begin
        if (vector[WINDOW]) begin
          vector         = vector >> 1;
          current.lowest = current.lowest + 1'b1;
        end
      end
    end

    current.map     = vector[SPAN-1:WINDOW];
    current.history = vector[WINDOW-1:0];
    if (classify_r) begin
      shadow_nxt[channel] = current;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= '0;
      classify_r   <= 1'b0;
      classified_r <= 1'b0;
      shadow_r     <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
        enable_r[c] <= i_chan[c].en;
      end
      classify_r   <= i_valid && ready;
      classified_r <= classify_r;
      shadow_r     <= shadow_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && ready) begin
      classify_req_r <= i_req;
    end
  end

  // Expected results in request order
  assign result_taken = result_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r   <= '0;
      queue_rd_r   <= '0;
      queue_fill_r <= '0;
    end else begin
      queue_wr_r   <= queue_wr_r + queue_ptr_t'(classify_r);
      queue_rd_r   <= queue_rd_r + queue_ptr_t'(result_taken);
      queue_fill_r <= queue_fill_r + queue_fill_t'(classify_r) - queue_fill_t'(result_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (classify_r) begin
      queue_r[queue_wr_r] <= expected;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic                           check_result;
  logic                           check_expect;
  logic                           check_no_stall;
  logic                           check_bounded;
  logic                           check_head_open;
  logic       [CHANNEL_COUNT-1:0] check_state;
  logic                           check_stages;
  logic       [ RESULT_DEPTH-1:0] check_held;
  logic       [ RESULT_PTR_W-1:0] result_span;
  queue_ptr_t                     queue_span;

  // Results and CH_EXPECT against the reference
  always_comb begin
    check_result = !result_valid || (queue_fill_r != '0 && result == queue_r[queue_rd_r]);
    check_expect = 1'b1;
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      if (!classified_r && expect_seq[c] != SEQ_W'(shadow_r[c].lowest)) begin
        check_expect = 1'b0;
      end
    end
    check_no_stall  = classify_r || queue_fill_r >= 3 || ready;
    check_bounded   = (queue_fill_r <= 4);
    check_head_open = 1'b1;
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      if (shadow_r[c].map[0]) begin
        check_head_open = 1'b0;
      end
    end
  end

  // Tracker state, stages and held results against the reference, which
  // make the properties above inductive
  assign result_span = u_track.result_wr_r - u_track.result_rd_r;
  assign queue_span  = queue_wr_r - queue_rd_r;

  always_comb begin
    for (int unsigned c = 0; c < CHANNEL_COUNT; c++) begin
      if (classified_r && u_track.b_update && 32'(u_track.b_ch_r) == c) begin
        check_state[c] = u_track.b_expect_nxt == shadow_r[c].lowest
            && u_track.b_seen_nxt == {shadow_r[c].map, shadow_r[c].history};
      end else begin
        check_state[c] = u_track.expect_r[c] == shadow_r[c].lowest
            && u_track.seen_r[c] == {shadow_r[c].map, shadow_r[c].history};
      end
    end

    check_stages = u_track.a_valid_r == classify_r && u_track.b_valid_r == classified_r
        && u_track.enable_r == enable_r
        && 32'(queue_fill_r) == 32'(u_track.result_fill_r) + 32'(u_track.b_valid_r)
           + 32'(u_track.c_valid_r) + 32'(u_track.d_valid_r)
        && u_track.result_fill_r <= RESULT_DEPTH
        && result_span == u_track.result_fill_r[RESULT_PTR_W-1:0]
        && queue_span == queue_fill_r[QUEUE_PTR_W-1:0]
        && (!classify_r || (32'(u_track.a_ch_r) == 32'(classify_req_r.channel)
            && u_track.a_seq_r == seq_t'(classify_req_r.seq) && u_track.a_fault_r == classify_req_r.fault));

    for (int unsigned i = 0; i < RESULT_DEPTH; i++) begin
      check_held[i] = (32'(u_track.result_fill_r) <= i)
          || u_track.result_r[u_track.result_rd_r + RESULT_PTR_W'(i)] == queue_r[queue_rd_r + queue_ptr_t'(i)];
    end
  end

  // Immediate forms for the proof
  always_comb begin
    if (i_rst_n) begin
      assert (check_result);
      assert (check_expect);
      assert (check_no_stall);
      assert (check_bounded);
      assert (check_head_open);
      assert (check_state == '1);
      assert (check_stages);
      assert (check_held == '1);
    end
  end

`ifndef FORMAL
  a_result_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_result);

  a_expect_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_expect);

  a_no_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_no_stall);

  a_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_bounded);

  a_head_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_head_open);

  a_state_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_state == '1);

  a_stages_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_stages);

  a_held_results_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_held == '1);
`endif

endmodule
