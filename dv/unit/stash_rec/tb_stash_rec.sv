// ============================================================================
// tb_stash_rec.sv : stash back end against behavioural neighbours
// ============================================================================

module tb_stash_rec #(
    parameter int unsigned PORT = 0
);

  import hly_pkg::*;
  import hly_regs_pkg::*;
  import hly_stash_rec_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned ENTRIES = 100;
  localparam la_t RING_LA = 34'h1_0000_0000;
  localparam la_t REC_LA = 34'h0_0200_0000;
  localparam la_t REC_END = 34'h0_0300_0000;

  // Modes: 0 random, 1 4 KiB bursts at full rate, 2 64-byte bursts at full rate
  localparam int MODE_RANDOM = 0;
  localparam int MODE_4K = 1;
  localparam int MODE_64 = 2;

  typedef struct {
    int         lines;
    hly_class_e cls;
    hly_drop_e  fault;
    int         channel;
    int         first;
    line_t      data[BURST_LINES];
  } plan_t;

  typedef struct {
    bit             stored;
    hly_space_gnt_t gnt;
    int             ring_lines;
  } decision_t;

  typedef struct {
    int tag;
    int due;
    bit record;
    int burst;
  } ack_t;

  logic                                                         clk;
  logic                                                         rst_n;
  int                                                           cycle;
  int                                                           errors;
  int                                                           mode;
  bit                                                           capture;
  int                                                           bursts;

  // ==========================================================================
  // Design under test and staging buffer
  // ==========================================================================

  logic                                                         burst_valid;
  hly_burst_t                                                   burst;
  logic                                                         burst_ready;
  logic                                                         track_valid;
  hly_track_req_t                                               track_req;
  logic                                                         track_ready;
  logic                                                         res_valid;
  hly_track_res_t                                               res;
  logic                                                         res_ready;
  logic                                                         snapshot;
  logic           [PORT_CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] ch_class;
  logic                                                         space_valid;
  hly_space_req_t                                               space;
  logic                                                         space_ready;
  hly_space_gnt_t                                               gnt;
  logic                                                         rd_valid;
  stage_idx_t                                                   rd_line;
  logic                                                         rd_ready;
  logic                                                         rd_data_valid;
  line_t                                                        rd_data;
  burst_lines_t                                                 release_lines;
  logic                                                         req_valid;
  hly_req_t                                                     req;
  logic                                                         req_ready;
  logic                                                         rsp_valid;
  hly_rsp_t                                                     rsp;
  logic                                                         retire_valid;
  hly_retire_t                                                  retire;
  logic                                                         wr_valid;
  stage_idx_t                                                   wr_line;
  line_t                                                        wr_data;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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

  hly_stash_rec #(
      .PORT(PORT)
  ) u_rec (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_burst_valid (burst_valid),
      .i_burst       (burst),
      .o_burst_ready (burst_ready),
      .o_track_valid (track_valid),
      .o_track_req   (track_req),
      .i_track_ready (track_ready),
      .i_track_valid (res_valid),
      .i_track_res   (res),
      .o_track_ready (res_ready),
      .i_snapshot    (snapshot),
      .o_ch_class    (ch_class),
      .o_space_valid (space_valid),
      .o_space       (space),
      .i_space_ready (space_ready),
      .i_space_gnt   (gnt),
      .o_rd_valid    (rd_valid),
      .o_rd_line     (rd_line),
      .i_rd_ready    (rd_ready),
      .i_rd_valid    (rd_data_valid),
      .i_rd_data     (rd_data),
      .o_release     (release_lines),
      .o_req_valid   (req_valid),
      .o_req         (req),
      .i_req_ready   (req_ready),
      .i_rsp_valid   (rsp_valid),
      .i_rsp         (ack_of(rsp)),
      .o_retire_valid(retire_valid),
      .o_retire      (retire)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  plan_t     plan       [];
  decision_t decisions  [$            ];
  int        decided;
  int        held;
  int        write_ptr;
  int        data_burst;
  int        data_line;
  int        rec_burst;
  int        ret_burst;
  int        acked      [int];
  bit        rec_acked  [int];
  int        counts     [PORT_CHANNELS] [CLASSES];

  function automatic void fail(string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic bit stores(int index);
    return plan[index].cls inside {CLASS_GOOD, CLASS_GAP};
  endfunction

  function automatic hly_drop_e track_drop(hly_class_e cls, hly_drop_e fault);
    case (cls)
      CLASS_LATE:    return DROP_LATE;
      CLASS_DUP:     return DROP_DUP;
      CLASS_CORRUPT: return fault;
      default:       return DROP_NONE;
    endcase
  endfunction

  // Record expected for a burst, built from the plan and the grant
  function automatic line_t expected_record(int index);
    hly_rec_body_t  body;
    hly_space_gnt_t grant;
    grant          = decisions[index].gnt;
    body           = '0;
    body.seq       = 32'(index);
    body.channel   = CHAN_W'(PORT * PORT_CHANNELS + plan[index].channel);
    body.cls       = plan[index].cls;
    body.drop      = stores(index) ? grant.drop : track_drop(plan[index].cls, plan[index].fault);
    body.ring      = (stores(index) && grant.drop != DROP_NO_RING) ? grant.ring : '0;
    body.timestamp = 64'(index) * 64'd1000;
    body.length    = 13'(plan[index].lines * 64);
    body.beats     = 16'(plan[index].lines);
    body.lost      = 32'(index * 3);
    body.off       = decisions[index].stored ? grant.off : '0;
    body.crc       = 32'hC0DE_0000 + 32'(index);
    body.crc_calc  = 32'hFEED_0000 + 32'(index);
    if (decisions[index].stored) begin
      body.seg        = grant.seg;
      body.trig_burst = grant.trig_burst;
      body.end_burst  = grant.end_burst;
    end
    return record_line(body);
  endfunction

  // ==========================================================================
  // Receiver: staging writes, then the descriptor
  // ==========================================================================

  hly_burst_t descriptors[$];

  initial begin
    wr_valid = 1'b0;
    @(posedge rst_n);
    for (int index = 0; index < bursts; index++) begin
      automatic int lines = plan[index].lines;
      automatic hly_burst_t desc;
      while (held + lines > int'(STAGE_LINES)) begin
        wr_valid <= 1'b0;
        @(posedge clk);
      end
      plan[index].first = write_ptr;
      for (int line = 0; line < lines; line++) begin
        while (mode == MODE_RANDOM && $urandom_range(
            0, 9
        ) == 0) begin
          wr_valid <= 1'b0;
          @(posedge clk);
        end
        wr_valid <= 1'b1;
        wr_line  <= stage_idx_t'(write_ptr);
        wr_data  <= plan[index].data[line];
        write_ptr = (write_ptr + 1) % int'(STAGE_LINES);
        held++;
        @(posedge clk);
      end
      desc               = '0;
      desc.hdr.seq       = 32'(index);
      desc.hdr.channel   = PORT_CHAN_W'(plan[index].channel);
      desc.hdr.length    = 13'(lines * 64);
      desc.hdr.timestamp = 64'(index) * 64'd1000;
      desc.hdr.crc       = 32'hC0DE_0000 + 32'(index);
      desc.beats         = 16'(lines);
      desc.first         = stage_idx_t'(plan[index].first);
      desc.lines         = burst_lines_t'(lines);
      desc.fault         = plan[index].fault;
      desc.crc_calc      = 32'hFEED_0000 + 32'(index);
      descriptors.push_back(desc);
    end
    wr_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && burst_valid && burst_ready) void'(descriptors.pop_front());
  end

  always @(negedge clk) begin
    burst_valid = (descriptors.size() != 0);
    if (descriptors.size() != 0) burst = descriptors[0];
  end

  // ==========================================================================
  // Tracker: results in request order
  // ==========================================================================

  int track_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (track_valid && track_ready) begin
        track_queue.push_back(int'(track_req.seq));
        if (track_req.fault != plan[int'(track_req.seq)].fault) fail("tracker request fault");
      end
      if (res_valid && res_ready) void'(track_queue.pop_front());
    end
  end

  always @(negedge clk) begin
    track_ready = (mode != MODE_RANDOM) || ($urandom_range(0, 3) != 0);
    res_valid = (track_queue.size() != 0) && ((mode != MODE_RANDOM) || ($urandom_range(0, 2) != 0));
    res = '0;
    if (track_queue.size() != 0) begin
      res.cls  = plan[track_queue[0]].cls;
      res.drop = track_drop(plan[track_queue[0]].cls, plan[track_queue[0]].fault);
      res.lost = 32'(track_queue[0] * 3);
    end
  end

  // ==========================================================================
  // Ring manager: grants with every drop reason
  // ==========================================================================

  // A capture run places the bursts in one segment of a ring whose size and
  // segment count change every few stored bursts. Each new layout starts near
  // the segment's end, so that bursts soon wrap to its first line.
  int ring_off;
  int cap_lines;
  int cap_segs;
  int cap_active;
  int cap_left;
  int cap_wraps;
  int cap_inner_wraps;
  int cap_trig;
  int cap_end;
  int cap_both;
  int cap_ret_end;

  function automatic void new_layout();
    int seg_lines;
    cap_lines  = 16384 * (($urandom_range(0, 3) == 3) ? 5 : $urandom_range(1, 3));
    cap_segs   = 1 << $urandom_range(1, 4);
    cap_active = $urandom_range(0, cap_segs - 1);
    seg_lines  = cap_lines / cap_segs;
    ring_off   = cap_active * seg_lines + seg_lines - $urandom_range(1, 2 * BURST_LINES);
    cap_left   = $urandom_range(4, 16);
  endfunction

  always @(negedge clk) begin
    automatic int roll = $urandom_range(0, 19);
    space_ready = (mode != MODE_RANDOM) || ($urandom_range(0, 3) != 0);
    gnt         = '0;
    if (space_valid) begin
      if (!space.store || mode != MODE_RANDOM || roll < 16) gnt.drop = DROP_NONE;
      else if (roll < 18) gnt.drop = capture ? DROP_NONE : DROP_FULL;
      else if (roll < 19) gnt.drop = DROP_NO_WIN;
      else gnt.drop = DROP_NO_RING;
      gnt.ring     = RING_W'(space.channel);
      gnt.epoch    = decided[0];
      gnt.win      = WIN_W'(space.channel + 1);
      gnt.iso      = decided[1];
      gnt.nt       = decided[2];
      gnt.part     = PART_W'(decided);
      gnt.entries  = ring_off_t'(ENTRIES);
      gnt.off      = ring_off_t'(ring_off);
      gnt.ring_la  = RING_LA + la_t'(space.channel) * la_t'(34'h10_0000);
      gnt.rec_la   = REC_LA + la_t'(decided);
      gnt.rec_part = PART_W'(7 - decided % 8);
      if (capture && space.store && gnt.drop == DROP_NONE) begin
        automatic int seg_lines = cap_lines / cap_segs;
        roll           = $urandom_range(0, 7);
        gnt.entries    = ring_off_t'(seg_lines);
        gnt.seg_base   = ring_off_t'(cap_active * seg_lines);
        gnt.seg        = seg_t'(cap_active);
        gnt.trig_burst = (roll == 0) || (roll == 2);
        gnt.end_burst  = (roll == 1) || (roll == 2);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && space_valid && space_ready) begin
      decision_t decision;
      decision.gnt        = gnt;
      decision.stored     = space.store && (gnt.drop == DROP_NONE);
      decision.ring_lines = capture ? cap_lines : ENTRIES;
      if (space.lines != burst_lines_t'(plan[decided].lines)) fail("space request lines");
      if (space.store != stores(decided)) fail("space request store");
      if (space.channel != PORT_CHAN_W'(plan[decided].channel)) fail("space request channel");
      if (decision.stored && !capture) ring_off = (ring_off + plan[decided].lines) % ENTRIES;
      if (decision.stored && capture) begin
        automatic int base = int'(gnt.seg_base);
        automatic int size = int'(gnt.entries);
        automatic int span = int'(gnt.off) - base + plan[decided].lines;
        if (span > size) begin
          cap_wraps++;
          if (base != 0 && base + size != cap_lines) cap_inner_wraps++;
        end
        ring_off = base + span % size;
        cap_trig += int'(gnt.trig_burst);
        cap_end += int'(gnt.end_burst);
        cap_both += int'(gnt.trig_burst && gnt.end_burst);

        // An end burst moves the ring to the next segment's first line
        if (gnt.end_burst) begin
          cap_active = (cap_active + 1) % cap_segs;
          ring_off   = cap_active * size;
        end
        cap_left--;
        if (cap_left == 0) new_layout();
      end
      counts[plan[decided].channel][plan[decided].cls]++;
      decisions.push_back(decision);
      decided++;
    end
    if (rst_n) held -= int'(release_lines);
    if (held < 0) fail("staging released beyond what was written");
  end

  // ==========================================================================
  // Crossbar: random ready, acknowledgements out of order, one per cycle
  // ==========================================================================

  ack_t pending[$];

  always @(negedge clk) begin
    req_ready = (mode != MODE_RANDOM) || ($urandom_range(0, 4) != 0);
  end

  task automatic check_record();
    automatic int index = rec_burst;
    if (index >= decided) begin
      fail("record before its ring decision");
      return;
    end
    if (req.la != REC_LA + la_t'(index)) fail($sformatf("record %0d address %h", index, req.la));
    if (req.tag != tag_t'(index % STASH_SLOTS)) fail($sformatf("record %0d tag", index));
    if (req.part != PART_W'(7 - index % 8) || req.iso || req.nt) fail("record attributes");
    if (decisions[index].stored && acked[index] != plan[index].lines) begin
      fail($sformatf(
           "record %0d sent after %0d of %0d acknowledgements",
           index,
           acked[index],
           plan[index].lines
           ));
    end
    if (req.data != expected_record(index)) fail($sformatf("record %0d content", index));
    rec_burst++;
  endtask

  task automatic check_line();
    int index;
    int ring_index;
    int base;
    int size;
    while (data_burst < decided && !decisions[data_burst].stored) data_burst++;
    index = data_burst;
    if (index >= decided) begin
      fail("ring line before its ring decision");
      return;
    end
    base = int'(decisions[index].gnt.seg_base);
    size = int'(decisions[index].gnt.entries);
    ring_index = base + (int'(decisions[index].gnt.off) - base + data_line) % size;
    if (ring_index >= decisions[index].ring_lines) fail("ring index past the ring end");
    if (req.la != decisions[index].gnt.ring_la + la_t'(ring_index)) begin
      fail($sformatf("burst %0d line %0d address %h", index, data_line, req.la));
    end
    if (req.tag != tag_t'(index % STASH_SLOTS)) fail("ring line tag");
    if (req.data != plan[index].data[data_line])
      fail($sformatf("burst %0d line %0d data", index, data_line));
    if (req.part != decisions[index].gnt.part || req.iso != decisions[index].gnt.iso ||
        req.nt != decisions[index].gnt.nt) begin
      fail("ring line attributes");
    end
    data_line++;
    if (data_line == plan[index].lines) begin
      data_line = 0;
      data_burst++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rsp_valid <= 1'b0;
    if (rst_n && req_valid && req_ready) begin
      ack_t ack;
      ack.tag = int'(req.tag);
      ack.due = cycle + ((mode == MODE_RANDOM) ? 8 + $urandom_range(0, 30) : 12);
      if (req.src != src_t'(SRC_STASH + PORT) || req.op != OP_WRITE || req.mask != '1)
        fail("request format");
      ack.record = (req.la >= REC_LA) && (req.la < REC_END);
      if (ack.record) begin
        ack.burst = rec_burst;
        check_record();
      end else begin
        check_line();
        ack.burst = data_burst - ((data_line == 0) ? 1 : 0);
      end
      pending.push_back(ack);
    end
    if (rst_n && pending.size() != 0) begin
      automatic int pick = -1;
      for (int index = 0; index < pending.size(); index++) begin
        if (pending[index].due <= cycle && (pick < 0 || (mode == MODE_RANDOM && $urandom_range(
                0, 1
            ) != 0))) begin
          pick = index;
        end
      end
      if (pick >= 0) begin
        rsp_valid <= 1'b1;
        rsp       <= '0;
        rsp.src   <= src_t'(SRC_STASH + PORT);
        rsp.tag   <= tag_t'(pending[pick].tag);
        if (pending[pick].record) rec_acked[pending[pick].burst] = 1'b1;
        else acked[pending[pick].burst]++;
        pending.delete(pick);
      end
    end
    if (rst_n && retire_valid) begin
      automatic int index = ret_burst;
      if (index >= decided) fail("retirement before its decision");
      else begin
        if (!rec_acked.exists(index))
          fail($sformatf("burst %0d retired before its record acknowledgement", index));
        if (retire.stored != decisions[index].stored || retire.lines != burst_lines_t'(plan[index].lines) ||
            retire.epoch != decisions[index].gnt.epoch || retire.ring != decisions[index].gnt.ring ||
            retire.win != decisions[index].gnt.win) begin
          fail($sformatf("burst %0d retirement fields", index));
        end
        if (retire.seg != decisions[index].gnt.seg ||
            retire.end_burst != decisions[index].gnt.end_burst) begin
          fail($sformatf("burst %0d retirement capture fields", index));
        end
        cap_ret_end += int'(retire.end_burst);
      end
      ret_burst++;
    end
  end

  // ==========================================================================
  // Plan, run and final checks
  // ==========================================================================

  function automatic void make_plan();
    plan = new[bursts];
    foreach (plan[index]) begin
      automatic int roll = $urandom_range(0, 9);
      if (mode == MODE_64) plan[index].lines = 1;
      else if (mode == MODE_4K) plan[index].lines = BURST_LINES;
      else if (roll < 4) plan[index].lines = 1;
      else if (roll < 7) plan[index].lines = $urandom_range(1, BURST_LINES);
      else plan[index].lines = BURST_LINES;
      roll = $urandom_range(0, 9);
      if (mode != MODE_RANDOM || roll < 6) plan[index].cls = CLASS_GOOD;
      else if (roll < 7) plan[index].cls = CLASS_GAP;
      else if (roll < 8) plan[index].cls = CLASS_DUP;
      else if (roll < 9) plan[index].cls = CLASS_LATE;
      else plan[index].cls = CLASS_CORRUPT;
      plan[index].fault = (plan[index].cls == CLASS_CORRUPT) ? hly_drop_e'($urandom_range(1, 5)) :
          DROP_NONE;
      plan[index].channel = $urandom_range(0, PORT_CHANNELS - 1);
      for (int line = 0; line < BURST_LINES; line++) begin
        for (int word = 0; word < LINE_W / 32; word++)
        plan[index].data[line][word*32+:32] = $urandom;
      end
    end
  endfunction

  initial begin
    string test_name;
    int    start;
    int    took;
    int    allowed;
    rst_n     = 1'b0;
    snapshot  = 1'b0;
    rsp_valid = 1'b0;
    errors    = 0;
    cycle     = 0;
    mode      = MODE_RANDOM;
    capture   = 1'b0;
    bursts    = 600;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (test_name == "rate_4k") mode = MODE_4K;
    else if (test_name == "rate_64") mode = MODE_64;
    else if (test_name == "capture") capture = 1'b1;
    else if (test_name != "random") $fatal(1, "unknown test %s", test_name);
    ring_off = 0;
    if (capture) new_layout();
    void'($value$plusargs("BURSTS=%d", bursts));
    make_plan();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    start = cycle;
    while (ret_burst < bursts && cycle - start < WATCHDOG - 1000) @(posedge clk);
    took = cycle - start;
    repeat (5) @(posedge clk);

    // Class counters through the snapshot
    snapshot <= 1'b1;
    @(posedge clk);
    snapshot <= 1'b0;
    repeat (3) @(posedge clk);
    for (int chan = 0; chan < PORT_CHANNELS; chan++) begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (ch_class[chan][cls] != COUNT_W'(counts[chan][cls])) begin
          fail($sformatf(
               "channel %0d class %0d count %0d, expected %0d",
               chan,
               cls,
               ch_class[chan][cls],
               counts[chan][cls]
               ));
        end
      end
    end
    if (ret_burst != bursts) fail($sformatf("%0d of %0d bursts retired", ret_burst, bursts));
    if (rec_burst != bursts) fail($sformatf("%0d of %0d records sent", rec_burst, bursts));
    if (held != 0) fail($sformatf("%0d staging lines never released", held));

    // Capture cases that the run must have met
    if (capture) begin
      $display("capture: %0d wraps, %0d inside the ring, %0d trigger, %0d end, %0d both",
               cap_wraps, cap_inner_wraps, cap_trig, cap_end, cap_both);
      if (cap_inner_wraps < 5) fail("too few wraps at a segment end inside the ring");
      if (cap_trig == 0 || cap_end == 0 || cap_both == 0) fail("a capture flag never granted");
      if (cap_ret_end != cap_end) fail("end bursts granted and retired differ");
    end

    // Ring lines and records leave at up to one line per cycle
    if (mode == MODE_4K) allowed = bursts * (BURST_LINES + 1) + 200;
    else if (mode == MODE_64) allowed = bursts * 2 + 200;
    else allowed = WATCHDOG;
    $display("%0d bursts in %0d cycles (allowed %0d)", bursts, took, allowed);
    if (took > allowed) fail("slower than the port rate");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
