// ============================================================================
// hly_stash_rx.sv : stash port receiver, checks and staging writes
// ============================================================================

module hly_stash_rx
  import hly_pkg::*;
  import hly_stash_crc_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_enable,
    input logic [PORT_CHANNELS-1:0] i_chan_en,

    // AXI4-Stream subordinate
    input  logic                    i_tvalid,
    output logic                    o_tready,
    input  logic [STASH_DATA_W-1:0] i_tdata,
    input  logic [STASH_KEEP_W-1:0] i_tkeep,
    input  logic                    i_tlast,
    input  logic [STASH_USER_W-1:0] i_tuser,

    // Staging writes
    output logic                            o_wr_valid,
    output stage_idx_t                      o_wr_line,
    output logic         [STASH_DATA_W-1:0] o_wr_data,
    input  burst_lines_t                    i_release,

    // Closed bursts
    output logic       o_burst_valid,
    output hly_burst_t o_burst,
    input  logic       i_burst_ready,

    // Protocol errors
    output logic     o_err_valid,
    output hly_err_t o_err
);

  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned PEND_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned FREE_W = $clog2(STAGE_LINES + 1);
  localparam int unsigned BEAT_OFF_W = $clog2(STASH_KEEP_W);
  localparam int unsigned MAX_LEN = BURST_LINES * LINE_BYTES;
  localparam int unsigned ERR_SRC = (PORT == 0) ? ERR_SRC_STASH : ERR_SRC_STASH1;

  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [FREE_W-1:0] free_t;
  typedef logic [BEATS_W-1:0] beats_t;

  // ==========================================================================
  // Input register
  // ==========================================================================

  // The pins load flops when a beat is taken and nothing else sees them, so
  // every check runs a cycle later on the registered beat. The channel enables
  // are sampled with the beat, which keeps the enable seen at the take.
  logic                           take;
  logic                           in_valid_r;
  logic       [ STASH_DATA_W-1:0] in_data_r;
  logic       [ STASH_KEEP_W-1:0] in_keep_r;
  logic                           in_last_r;
  logic       [ STASH_USER_W-1:0] in_user_r;
  logic       [PORT_CHANNELS-1:0] in_chan_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_data_r    <= i_tdata;
      in_keep_r    <= i_tkeep;
      in_last_r    <= i_tlast;
      in_user_r    <= i_tuser;
      in_chan_en_r <= i_chan_en;
    end
  end

  // ==========================================================================
  // Header check
  // ==========================================================================

  hly_stash_hdr_t hdr_in;
  logic           hdr_len_ok;
  logic           hdr_ok;
  burst_lines_t   hdr_beats;

  assign hdr_in = hly_stash_hdr_t'(in_user_r);
  assign hdr_beats = burst_lines_t'(hdr_in.length >> BEAT_OFF_W);
  assign hdr_len_ok = (hdr_in.length[BEAT_OFF_W-1:0] == '0) && (hdr_beats != '0) &&
      (int'(hdr_in.length) <= MAX_LEN);
  assign hdr_ok = hdr_len_ok && (hdr_in.rsvd == '0) && in_chan_en_r[hdr_in.channel];

  // ==========================================================================
  // Port
  // ==========================================================================

  // TREADY depends on state only. The first beat of a burst waits for a
  // staging line before its header is seen, and every beat waits while the
  // descriptor FIFO could not take its burst. The beat in the input register
  // is not yet counted, so its line and descriptor are reserved as well.
  logic         first_r;
  logic         hdr_ok_r;
  logic         len_ok_r;
  burst_lines_t left_r;
  free_t        free_r;
  free_t        free_nxt;
  stage_idx_t   wr_ptr_r;
  pend_t        pend_r;
  pend_t        pend_nxt;
  logic         need_space;
  logic         next_space;
  free_t        lines_needed;
  pend_t        pend_ahead;
  logic         desc_room;
  logic         line_room;
  logic         step;

  // Out of reset from the second cycle after it
  logic         run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign need_space   = first_r || (hdr_ok_r && (left_r != '0));
  assign next_space   = in_valid_r ? (in_last_r || need_space) : need_space;
  assign lines_needed = free_t'(in_valid_r && need_space) + free_t'(next_space);
  assign pend_ahead   = pend_r + pend_t'(in_valid_r && in_last_r);
  assign desc_room    = (pend_ahead < pend_t'(DESC_DEPTH));
  assign line_room    = (free_r >= lines_needed);
  assign o_tready     = run_r && i_enable && desc_room && line_room;
  assign take         = i_tvalid && o_tready;
  assign step         = in_valid_r;

  // Beat classification
  logic         burst_hdr_ok;
  logic         burst_len_ok;
  burst_lines_t left_now;
  burst_lines_t left_nxt;
  logic         crc_beat;
  logic         crc_last;
  logic         store;
  logic         past_len;
  logic         trunc;
  logic         keep_full;

  assign burst_hdr_ok = first_r ? hdr_ok : hdr_ok_r;
  assign burst_len_ok = first_r ? hdr_len_ok : len_ok_r;
  assign left_now     = first_r ? (hdr_len_ok ? hdr_beats : burst_lines_t'(BURST_LINES)) : left_r;
  assign crc_beat     = (left_now != '0);
  assign left_nxt     = crc_beat ? left_now - burst_lines_t'(1) : '0;
  assign crc_last     = crc_beat && (in_last_r || (left_nxt == '0));
  assign store        = burst_hdr_ok && crc_beat;
  assign past_len     = burst_len_ok && !crc_beat;
  assign trunc        = in_last_r && burst_len_ok && (left_nxt != '0);
  assign keep_full    = &in_keep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r  <= 1'b1;
      hdr_ok_r <= 1'b0;
      len_ok_r <= 1'b0;
      left_r   <= '0;
    end else if (step) begin
      first_r  <= in_last_r;
      hdr_ok_r <= burst_hdr_ok;
      len_ok_r <= burst_len_ok;
      left_r   <= left_nxt;
    end
  end

  // ==========================================================================
  // Staging space and descriptor count
  // ==========================================================================

  assign free_nxt = free_r - free_t'(step && store) + free_t'(i_release);
  assign pend_nxt = pend_r + pend_t'(step && in_last_r) - pend_t'(o_burst_valid && i_burst_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r   <= free_t'(STAGE_LINES);
      wr_ptr_r <= '0;
      pend_r   <= '0;
    end else begin
      free_r   <= free_nxt;
      wr_ptr_r <= wr_ptr_r + stage_idx_t'(step && store);
      pend_r   <= pend_nxt;
    end
  end

  // ==========================================================================
  // Burst totals
  // ==========================================================================

  hly_stash_hdr_t hdr_r;
  beats_t         beats_r;
  burst_lines_t   lines_r;
  stage_idx_t     first_line_r;
  logic           partial_r;
  logic           over_r;
  logic           trunc_r;

  always_ff @(posedge i_clk) begin
    if (step) begin
      if (first_r) begin
        hdr_r        <= hdr_in;
        beats_r      <= beats_t'(1);
        lines_r      <= burst_lines_t'(store);
        first_line_r <= wr_ptr_r;
        partial_r    <= !keep_full;
        over_r       <= 1'b0;
      end else begin
        beats_r   <= (beats_r == '1) ? beats_r : beats_r + beats_t'(1);
        lines_r   <= lines_r + burst_lines_t'(store);
        partial_r <= partial_r || !keep_full;
        over_r    <= over_r || past_len;
      end
      trunc_r <= trunc;
    end
  end

  // ==========================================================================
  // Beat register
  // ==========================================================================

  logic                          beat_valid_r;
  logic                          beat_first_r;
  logic                          beat_last_r;
  logic                          beat_store_r;
  logic                          beat_crc_r;
  logic                          beat_crc_last_r;
  stage_idx_t                    beat_line_r;
  logic       [STASH_DATA_W-1:0] beat_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      beat_first_r    <= first_r;
      beat_last_r     <= in_last_r;
      beat_store_r    <= store;
      beat_crc_r      <= crc_beat;
      beat_crc_last_r <= crc_last;
      beat_line_r     <= wr_ptr_r;
      beat_data_r     <= in_data_r;
    end
  end

  assign o_wr_valid = beat_valid_r && beat_store_r;
  assign o_wr_line  = beat_line_r;
  assign o_wr_data  = beat_data_r;

  // ==========================================================================
  // CRC
  // ==========================================================================

  logic             crc_valid;
  logic [CRC_W-1:0] crc;

  hly_stash_crc u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_valid_r && beat_crc_r),
      .i_first(beat_first_r),
      .i_last (beat_crc_last_r),
      .i_data (beat_data_r),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  // ==========================================================================
  // Burst close
  // ==========================================================================

  logic       close;
  hly_drop_e  fault;
  hly_burst_t closed;
  logic       proto;

  assign close = beat_valid_r && beat_last_r;
  assign proto = partial_r || trunc_r || over_r;

  always_comb begin
    if (!hdr_ok_r) begin
      fault = DROP_HEADER;
    end else if (partial_r) begin
      fault = DROP_PARTIAL;
    end else if (trunc_r) begin
      fault = DROP_TRUNC;
    end else if (over_r) begin
      fault = DROP_OVERLONG;
    end else begin
      fault = DROP_NONE;
    end
  end

  always_comb begin
    closed          = '0;
    closed.hdr      = hdr_r;
    closed.beats    = beats_r;
    closed.first    = first_line_r;
    closed.lines    = lines_r;
    closed.fault    = fault;
    closed.crc_calc = '0;
  end

  // Descriptors wait out the CRC latency
  logic       close_valid_r1;
  logic       close_valid_r2;
  hly_burst_t close_r1;
  hly_burst_t close_r2;
  hly_burst_t joined;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid_r1 <= 1'b0;
      close_valid_r2 <= 1'b0;
    end else begin
      close_valid_r1 <= close;
      close_valid_r2 <= close_valid_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close) begin
      close_r1 <= closed;
    end
    if (close_valid_r1) begin
      close_r2 <= close_r1;
    end
  end

  // An overlong burst's CRC is final before its TLAST. o_crc holds it until
  // two cycles after the next burst's first beat, which is past this join.
  always_comb begin
    joined          = close_r2;
    joined.crc_calc = crc;
    if (close_r2.fault == DROP_NONE && crc != close_r2.hdr.crc) begin
      joined.fault = DROP_CRC;
    end
  end

  // ==========================================================================
  // Descriptor FIFO
  // ==========================================================================

  logic       desc_push_ready;
  logic       desc_next_valid;
  hly_burst_t desc_next;
  pend_t      desc_count;
  logic       unused_fifo;

  hly_fifo_reg #(
      .T    (hly_burst_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(close_valid_r2),
      .i_push_data (joined),
      .o_push_ready(desc_push_ready),
      .o_pop_valid (o_burst_valid),
      .o_pop_data  (o_burst),
      .i_pop_ready (i_burst_ready),
      .o_next_valid(desc_next_valid),
      .o_next_data (desc_next),
      .o_count     (desc_count)
  );

  assign unused_fifo = ^{desc_next_valid, desc_next, desc_count};

  // ==========================================================================
  // Protocol error
  // ==========================================================================

  logic err_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= close && proto;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = '{cause: ERR_STASH_PROTO, src: ERR_SRC_W'(ERR_SRC), addr: '0};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_ready_before_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_tready);

  a_store_has_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step && store |-> free_r != '0);

  a_desc_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && in_last_r |-> pend_r < pend_t'(DESC_DEPTH));

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !o_tready ##1 $past(i_rst_n) |-> i_tvalid);

  a_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_r) + int'(i_release) <= int'(STAGE_LINES) && int'(i_release) <= int'(BURST_LINES));

  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pend_r) <= int'(DESC_DEPTH));

  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_valid_r2 |-> desc_push_ready);

  // The joined CRC is this burst's, because no later burst's CRC is final yet
  logic crc_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_pending_r <= 1'b0;
    end else if (crc_valid || close_valid_r2) begin
      crc_pending_r <= crc_valid && !close_valid_r2;
    end
  end

  a_crc_once_per_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_valid |-> !crc_pending_r);

  a_crc_before_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_valid_r2 |-> crc_valid || crc_pending_r);

  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close |-> int'(lines_r) <= int'(BURST_LINES));

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_enable, i_tvalid, i_burst_ready, i_release}
  ) && (!i_tvalid || !$isunknown(
      {i_tlast, i_tkeep}
  )));
`endif

endmodule
