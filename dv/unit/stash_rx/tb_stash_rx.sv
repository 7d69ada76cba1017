// ============================================================================
// tb_stash_rx.sv : stash receiver, CRC and staging testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_stash_rx;
  import hly_pkg::*;

  localparam longint WATCHDOG = 400_000;
  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned BEATS_MAX = 65_535;
  localparam int unsigned WARMUP = 8;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;

  typedef logic [STASH_DATA_W-1:0] beat_t;
  typedef logic [STASH_KEEP_W-1:0] keep_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG) $fatal(1, "watchdog: no end of test after %0d cycles", cycle);
  end

  function automatic void fail(string msg);
    errors++;
    if (errors < 40) $error("tb_stash_rx @%0d: %s", cycle, msg);
  endfunction

  // ==========================================================================
  // Units
  // ==========================================================================

  logic                             enable = 1'b0;
  logic         [PORT_CHANNELS-1:0] chan_en = '1;

  logic                             tvalid = 1'b0;
  logic                             tready;
  beat_t                            tdata;
  keep_t                            tkeep;
  logic                             tlast;
  logic         [ STASH_USER_W-1:0] tuser;

  logic                             wr_valid;
  stage_idx_t                       wr_line;
  beat_t                            wr_data;
  burst_lines_t                     release_lines = '0;

  logic                             burst_valid;
  hly_burst_t                       burst;
  logic                             burst_ready = 1'b0;

  logic                             err_valid;
  hly_err_t                         err;

  logic                             rd_valid = 1'b0;
  stage_idx_t                       rd_line = '0;
  logic                             rd_ready;
  logic                             rd_data_valid;
  beat_t                            rd_data;

  hly_stash_rx u_rx (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_enable     (enable),
      .i_chan_en    (chan_en),
      .i_tvalid     (tvalid),
      .o_tready     (tready),
      .i_tdata      (tdata),
      .i_tkeep      (tkeep),
      .i_tlast      (tlast),
      .i_tuser      (tuser),
      .o_wr_valid   (wr_valid),
      .o_wr_line    (wr_line),
      .o_wr_data    (wr_data),
      .i_release    (release_lines),
      .o_burst_valid(burst_valid),
      .o_burst      (burst),
      .i_burst_ready(burst_ready),
      .o_err_valid  (err_valid),
      .o_err        (err)
  );

  hly_stash_stage u_stage (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_line (wr_line),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_line (rd_line),
      .o_rd_ready(rd_ready),
      .o_rd_valid(rd_data_valid),
      .o_rd_data (rd_data)
  );

  // ==========================================================================
  // Reference CRC
  // ==========================================================================

  // IEEE 802.3 CRC-32 one bit at a time: reflected, initial all ones, final
  // complement, bytes in address order
  function automatic logic [31:0] crc_bytes(logic [31:0] state, byte unsigned data[$]);
    foreach (data[idx]) begin
      state ^= {24'd0, data[idx]};
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        state = state[0] ? ((state >> 1) ^ CRC_POLY) : (state >> 1);
      end
    end
    return state;
  endfunction

  function automatic logic [31:0] crc_beats(beat_t beats[$]);
    byte unsigned bytes[$];
    foreach (beats[beat_idx]) begin
      for (int byte_idx = 0; byte_idx < STASH_KEEP_W; byte_idx++) begin
        bytes.push_back(beats[beat_idx][8*byte_idx+:8]);
      end
    end
    return ~crc_bytes(32'hFFFF_FFFF, bytes);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  class stim_burst;
    hly_stash_hdr_t hdr;
    int unsigned    beats;
    beat_t          data  [$];
    keep_t          keep  [$];

    // Beats past the stored data and keep patterns repeat them
    function beat_t data_at(int unsigned idx);
      return data[idx%data.size()];
    endfunction

    function keep_t keep_at(int unsigned idx);
      return keep[idx%keep.size()];
    endfunction
  endclass

  int unsigned gap_pct = 0;
  stim_burst   drive_q        [$];
  bit          driving = 1'b0;

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < STASH_DATA_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  // A well-formed burst of `length` bytes sent as `beats` beats, with the CRC
  // of its declared payload
  function automatic stim_burst make_burst(int unsigned length, int unsigned beats,
                                           int unsigned channel);
    stim_burst   stim = new();
    int unsigned declared;
    int unsigned kept;
    beat_t       payload      [$];
    stim.hdr.seq       = $urandom;
    stim.hdr.timestamp = {$urandom, $urandom};
    stim.hdr.length    = 13'(length);
    stim.hdr.channel   = 3'(channel);
    stim.hdr.rsvd      = '0;
    stim.beats         = beats;
    declared           = (length % 64 == 0 && length >= 64 && length <= 4096) ? length / 64 : 0;
    kept               = (beats > declared) ? beats : declared;
    if (kept > 96) kept = 96;
    for (int unsigned idx = 0; idx < kept; idx++) stim.data.push_back(random_beat());
    for (int unsigned idx = 0; idx < declared; idx++) payload.push_back(stim.data[idx]);
    stim.hdr.crc = crc_beats(payload);
    stim.keep.push_back('1);
    return stim;
  endfunction

  function automatic keep_t partial_keep();
    keep_t keep = keep_t'({$urandom, $urandom});
    keep[$urandom_range(STASH_KEEP_W-1)] = 1'b0;
    return keep;
  endfunction

  // Make beat `idx` partial; later beats keep their own pattern
  function automatic void set_partial(stim_burst stim, int unsigned idx);
    while (stim.keep.size() <= idx + 1) stim.keep.push_back('1);
    stim.keep[idx] = partial_keep();
  endfunction

  // Driver: TVALID holds until taken, payload is unknown between beats
  task automatic drive_idle();
    tvalid = 1'b0;
    tdata  = 'x;
    tkeep  = 'x;
    tlast  = 1'bx;
    tuser  = 'x;
  endtask

  task automatic drive_burst(stim_burst stim);
    for (int unsigned idx = 0; idx < stim.beats; idx++) begin
      while (gap_pct != 0 && $urandom_range(
          99
      ) < gap_pct) begin
        drive_idle();
        @(negedge clk);
      end
      tvalid = 1'b1;
      tdata  = stim.data_at(idx);
      tkeep  = stim.keep_at(idx);
      tlast  = (idx == stim.beats - 1);
      tuser  = (idx == 0) ? STASH_USER_W'(stim.hdr) : {5{$urandom}};
      do @(posedge clk); while (!tready && rst_n);

      // A reset ends the burst, as it would the sender's
      if (!rst_n) begin
        drive_idle();
        while (!rst_n) @(negedge clk);
        return;
      end
      @(negedge clk);
    end
    drive_idle();
  endtask

  initial begin
    drive_idle();
    forever begin
      @(negedge clk);
      while (drive_q.size() != 0) begin
        driving = 1'b1;
        drive_burst(drive_q.pop_front());
      end
      driving = 1'b0;
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  class exp_burst;
    int unsigned id;
    hly_burst_t  desc;
    beat_t       lines [$];
    bit          proto;
  endclass

  // Burst being received
  bit          m_first = 1'b1;
  int unsigned m_beats;
  bit          m_hdr_ok;
  bit          m_len_ok;
  int unsigned m_declared;
  bit          m_partial;
  beat_t       m_crc_data           [         $];
  exp_burst    m_cur;

  // Port state
  bit          m_run = 1'b0;
  int          m_free = STAGE_LINES;
  int          m_pend = 0;
  stage_idx_t  m_wr_ptr = '0;
  int unsigned m_ids = 0;

  exp_burst    exp_q                [         $];
  int unsigned err_exp_q            [         $];
  bit          err_seen             [int unsigned];
  beat_t       wr_exp_data          [         $];
  stage_idx_t  wr_exp_line          [         $];

  // Statistics of what the run reached
  int unsigned n_bursts = 0;
  int unsigned n_faults             [hly_drop_e];
  int unsigned n_full_stalls = 0;
  int unsigned n_desc_stalls = 0;
  int unsigned n_tput_lows = 0;
  int unsigned n_rd_refused = 0;
  bit          tput_check = 1'b0;

  function automatic bit length_ok(logic [12:0] length);
    return (length % 64 == 0) && (length >= 64) && (length <= 4096);
  endfunction

  function automatic bit need_space();
    return m_first || (m_hdr_ok && m_beats < m_declared);
  endfunction

  // The beat taken at the last edge, which the receiver holds in its input
  // register and has not counted yet
  bit          in_taken = 1'b0;
  bit          in_need;
  bit          in_store;
  bit          in_last;

  function automatic void model_beat(beat_t data, keep_t keep, bit last,
                                     logic [STASH_USER_W-1:0] user,
                                     logic [PORT_CHANNELS-1:0] chans);
    hly_stash_hdr_t hdr;
    int unsigned    limit;
    bit             trunc;
    bit             over;
    hly_drop_e      fault;
    in_need  = need_space();
    in_store = 1'b0;
    in_last  = last;
    if (m_first) begin
      hdr              = hly_stash_hdr_t'(user);
      m_cur            = new();
      m_cur.id         = m_ids++;
      m_cur.desc       = '0;
      m_cur.desc.hdr   = hdr;
      m_cur.desc.first = m_wr_ptr;
      m_len_ok         = length_ok(hdr.length);
      m_hdr_ok         = m_len_ok && hdr.rsvd == '0 && chans[hdr.channel];
      m_declared       = m_len_ok ? hdr.length / 64 : 0;
      m_beats          = 0;
      m_partial        = 1'b0;
      m_crc_data       = {};
      m_first          = 1'b0;
    end

    // Payload, CRC span and staging
    limit = m_len_ok ? m_declared : BURST_LINES;
    if (m_beats < limit) m_crc_data.push_back(data);
    if (m_hdr_ok && m_beats < m_declared) begin
      m_cur.lines.push_back(data);
      wr_exp_data.push_back(data);
      wr_exp_line.push_back(m_wr_ptr);
      m_wr_ptr++;
      m_free--;
      in_store = 1'b1;
    end
    if (keep != '1) m_partial = 1'b1;
    m_beats++;

    if (last) begin
      trunc = m_len_ok && m_beats < m_declared;
      over  = m_len_ok && m_beats > m_declared;
      if (!m_hdr_ok) fault = DROP_HEADER;
      else if (m_partial) fault = DROP_PARTIAL;
      else if (trunc) fault = DROP_TRUNC;
      else if (over) fault = DROP_OVERLONG;
      else fault = DROP_NONE;
      m_cur.desc.crc_calc = crc_beats(m_crc_data);
      if (fault == DROP_NONE && m_cur.desc.crc_calc != m_cur.desc.hdr.crc) fault = DROP_CRC;
      m_cur.desc.fault = fault;
      m_cur.desc.beats = BEATS_W'((m_beats > BEATS_MAX) ? BEATS_MAX : m_beats);
      m_cur.desc.lines = burst_lines_t'(m_cur.lines.size());
      m_cur.proto      = m_partial || trunc || over;
      if (m_cur.proto) err_exp_q.push_back(m_cur.id);
      exp_q.push_back(m_cur);
      m_pend++;
      m_first = 1'b1;
      n_bursts++;
      if (n_faults.exists(fault)) n_faults[fault]++;
      else n_faults[fault] = 1;
    end
  endfunction

  // ==========================================================================
  // Consumer
  // ==========================================================================

  typedef enum int {
    REL_PROMPT,
    REL_RANDOM,
    REL_SLOW
  } release_e;

  int unsigned ready_pct = 100;
  int unsigned rd_pct = 100;
  release_e    release_mode = REL_PROMPT;
  int unsigned slow_period = 8;

  stage_idx_t  read_line_q               [$];
  beat_t       read_data_q               [$];
  beat_t       rd_exp_data               [$];
  longint      rd_exp_cycle              [$];
  int          release_avail = 0;
  bit          rd_taken = 1'b0;

  // Inputs change on the falling edge, away from the sampling edge
  always @(negedge clk) begin
    int amount;
    burst_ready = rst_n && ($urandom_range(99) < ready_pct);
    if (!rst_n) rd_valid = 1'b0;

    // A refused read is held, as a sender would. It is dropped once a reset
    // has emptied the queue, because a reset of one cycle is low at no
    // falling edge after its rising edge.
    if (!rd_valid || rd_taken || read_line_q.size() == 0) begin
      rd_valid = read_line_q.size() != 0 && $urandom_range(99) < rd_pct;
      rd_line  = (read_line_q.size() != 0) ? read_line_q[0] : '0;
    end

    amount = (release_avail > int'(BURST_LINES)) ? BURST_LINES : release_avail;
    case (release_mode)
      REL_RANDOM: amount = $urandom_range(amount);
      REL_SLOW:   amount = (amount != 0 && cycle % slow_period == 0) ? 1 : 0;
      default:    ;
    endcase
    if (!rst_n) amount = 0;
    release_lines = burst_lines_t'(amount);
    release_avail -= amount;
  end

  hly_burst_t burst_prev;
  logic       burst_hold = 1'b0;

  // Everything in flight is lost in a reset
  function automatic void model_reset();
    m_first  = 1'b1;
    m_free   = STAGE_LINES;
    m_pend   = 0;
    m_wr_ptr = '0;
    exp_q.delete();
    err_exp_q.delete();
    err_seen.delete();
    wr_exp_data.delete();
    wr_exp_line.delete();
    read_line_q.delete();
    read_data_q.delete();
    rd_exp_data.delete();
    rd_exp_cycle.delete();
    release_avail = 0;
    rd_taken      = 1'b0;
    burst_hold    = 1'b0;
    in_taken      = 1'b0;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void check_desc(exp_burst want, hly_burst_t got);
    string what = $sformatf("burst %0d", want.id);
    if (got.hdr !== want.desc.hdr)
      fail($sformatf("%s: header %h, expected %h", what, got.hdr, want.desc.hdr));
    if (got.beats !== want.desc.beats)
      fail($sformatf("%s: beats %0d, expected %0d", what, got.beats, want.desc.beats));
    if (got.first !== want.desc.first)
      fail($sformatf("%s: first line %0d, expected %0d", what, got.first, want.desc.first));
    if (got.lines !== want.desc.lines)
      fail($sformatf("%s: lines %0d, expected %0d", what, got.lines, want.desc.lines));
    if (got.fault !== want.desc.fault)
      fail($sformatf("%s: fault %s, expected %s", what, got.fault.name(), want.desc.fault.name()));
    if (got.crc_calc !== want.desc.crc_calc)
      fail($sformatf("%s: CRC %h, expected %h", what, got.crc_calc, want.desc.crc_calc));
    if (want.proto && !err_seen.exists(want.id))
      fail($sformatf("%s: no protocol error before its descriptor", what));
  endfunction

  always @(posedge clk) begin
    bit exp_ready;
    bit need_now;
    bit need_next;
    int free_now;
    int lines_needed;

    // The first edge in reset finds the state from before it
    if (!rst_n) begin
      if (tready !== 1'b0 && !m_run) fail("TREADY high in reset");
      m_run = 1'b0;
      model_reset();
    end else begin
      // TREADY from the port state before this edge. The beat in the input
      // register may still take a line, and the next beat may need one.
      need_now     = in_taken ? in_need : need_space();
      need_next    = in_taken ? (in_last || in_need) : need_space();
      free_now     = m_free + int'(in_taken && in_store);
      lines_needed = int'(in_taken && need_now) + int'(need_next);
      exp_ready    = m_run && enable && (m_pend < DESC_DEPTH) && (free_now >= lines_needed);
      if (tready !== exp_ready) begin
        fail($sformatf(
             "TREADY %b, expected %b (free %0d, pending %0d, first %0b)",
             tready,
             exp_ready,
             m_free,
             m_pend,
             m_first
             ));
      end
      if (tvalid && enable && m_pend >= DESC_DEPTH) n_desc_stalls++;
      if (tvalid && enable && free_now < lines_needed) n_full_stalls++;
      if (tput_check && cycle > WARMUP && tvalid && !tready) n_tput_lows++;

      // Beats
      in_taken = tvalid && tready;
      if (in_taken) model_beat(tdata, tkeep, tlast, tuser, chan_en);

      // Staging writes in arrival order
      if (wr_valid) begin
        if (wr_exp_line.size() == 0) begin
          fail("staging write with none expected");
        end else begin
          if (wr_line !== wr_exp_line[0])
            fail($sformatf("staging write to line %0d, expected %0d", wr_line, wr_exp_line[0]));
          if (wr_data !== wr_exp_data[0])
            fail($sformatf("staging write data of line %0d", wr_line));
          void'(wr_exp_line.pop_front());
          void'(wr_exp_data.pop_front());
        end
      end

      // Descriptors
      if (burst_hold && (!burst_valid || burst !== burst_prev))
        fail("descriptor changed before it was taken");
      burst_hold = burst_valid && !burst_ready;
      burst_prev = burst;
      if (burst_valid && burst_ready) begin
        if (exp_q.size() == 0) begin
          fail("descriptor with no burst");
        end else begin
          exp_burst want;
          want = exp_q.pop_front();
          check_desc(want, burst);
          for (int unsigned idx = 0; idx < want.lines.size(); idx++) begin
            read_line_q.push_back(stage_idx_t'(burst.first + idx));
            read_data_q.push_back(want.lines[idx]);
          end
          err_seen.delete(want.id);
        end
        m_pend--;
      end

      // Protocol errors
      if (err_valid) begin
        if (err.cause !== ERR_STASH_PROTO || err.src !== ERR_SRC_W'(ERR_SRC_STASH) ||
            err.addr !== '0)
          fail($sformatf("error record %p", err));
        if (err_exp_q.size() == 0) fail("protocol error with no faulty burst");
        else err_seen[err_exp_q.pop_front()] = 1'b1;
      end

      // Stage reads
      if (rd_valid) begin
        if (rd_ready !== !(wr_valid && wr_line[1:0] == rd_line[1:0]))
          fail($sformatf(
               "read ready %b with write %b to line %0d, read line %0d",
               rd_ready,
               wr_valid,
               wr_line,
               rd_line
               ));
        if (!rd_ready) n_rd_refused++;
      end
      rd_taken = rd_valid && rd_ready;
      if (rd_taken) begin
        rd_exp_data.push_back(read_data_q.pop_front());
        rd_exp_cycle.push_back(cycle + STAGE_RD_LAT);
        void'(read_line_q.pop_front());
      end
      if (rd_data_valid) begin
        if (rd_exp_data.size() == 0) begin
          fail("read data with no read");
        end else begin
          if (rd_exp_cycle[0] != cycle)
            fail($sformatf("read data at cycle %0d, expected %0d", cycle, rd_exp_cycle[0]));
          if (rd_data !== rd_exp_data[0]) fail("staging line read back wrong");
          void'(rd_exp_data.pop_front());
          void'(rd_exp_cycle.pop_front());
          release_avail++;
        end
      end else if (rd_exp_cycle.size() != 0 && rd_exp_cycle[0] <= cycle) begin
        fail("read data missing");
      end

      m_free += release_lines;
      m_run = 1'b1;
    end
  end

  // ==========================================================================
  // Test control
  // ==========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit drained();
    return !driving && drive_q.size() == 0 && m_first && exp_q.size() == 0 &&
        read_line_q.size() == 0 && rd_exp_data.size() == 0 && release_avail == 0 &&
        release_lines == '0 && !burst_valid;
  endfunction

  task automatic wait_drained(longint limit);
    longint start = cycle;
    while (!drained()) begin
      if (cycle - start > limit) begin
        fail($sformatf(
             "not drained after %0d cycles: %0d bursts left to drive, %0d open",
             limit,
             drive_q.size(),
             exp_q.size()
             ));
        return;
      end
      @(posedge clk);
    end
    wait_cycles(8);
  endtask

  task automatic reset_unit();
    rst_n  = 1'b0;
    enable = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    enable = 1'b1;
  endtask

  `include "tb_stash_rx_tests.svh"

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    check_reference();
    reset_unit();
    case (test)
      "directed": test_directed();
      "random":   test_random();
      "b2b_64":   test_b2b_64();
      "b2b_4k":   test_b2b_4k();
      "full":     test_full();
      "saturate": test_saturate();
      "reset":    test_reset();
      default:    fail($sformatf("unknown test %s", test));
    endcase
    wait_drained(200_000);
    if (wr_exp_line.size() != 0) fail($sformatf("%0d staging writes missing", wr_exp_line.size()));
    if (err_exp_q.size() != 0) fail($sformatf("%0d protocol errors missing", err_exp_q.size()));
    if (m_free != int'(STAGE_LINES)) fail($sformatf("model free count %0d at the end", m_free));
    $display("bursts %0d, full stalls %0d, descriptor stalls %0d, refused reads %0d", n_bursts,
             n_full_stalls, n_desc_stalls, n_rd_refused);
    foreach (n_faults[fault]) $display("  fault %s: %0d", fault.name(), n_faults[fault]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
