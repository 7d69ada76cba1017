// ============================================================================
// tb_track.sv : sequence tracker testbench against a reference model
// ============================================================================

module tb_track;

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned WINDOW = 64;
  localparam int unsigned WATCHDOG = 1000000;
  localparam int unsigned MAX_REPORTS = 30;
  localparam logic [31:0] HALF = 32'h8000_0000;
  localparam logic [31:0] HIST_BASE = 32'hFFFF_FFC0;

  // o_expect may trail a retired result or a register pulse by this many cycles
  localparam int unsigned EXPECT_LAG = 1;

  // Classification cases of the model
  localparam int unsigned K_GOOD_NEXT = 0;
  localparam int unsigned K_GOOD_AHEAD = 1;
  localparam int unsigned K_DUP_MAP = 2;
  localparam int unsigned K_DUP_HIST = 3;
  localparam int unsigned K_LATE_HIST = 4;
  localparam int unsigned K_LATE_OLD = 5;
  localparam int unsigned K_GAP_SHORT = 6;
  localparam int unsigned K_GAP_FAR = 7;
  localparam int unsigned K_GAP_ADVANCE = 8;
  localparam int unsigned K_GAP_MAX = 9;
  localparam int unsigned K_LATE_HALF = 10;
  localparam int unsigned K_CORRUPT = 11;
  localparam int unsigned K_WRAP = 12;
  localparam int unsigned K_FIRST_SWAP = 13;
  localparam int unsigned K_ENABLE = 14;
  localparam int unsigned K_DISABLE = 15;
  localparam int unsigned K_RESYNC = 16;
  localparam int unsigned K_START_WRITE = 17;
  localparam int unsigned K_STALL = 18;
  localparam int unsigned K_BACK_TO_BACK = 19;
  localparam int unsigned K_LOST_LATE = 20;
  localparam int unsigned K_RESYNC_IN_FLIGHT = 21;
  localparam int unsigned K_SWITCHED = 22;
  localparam int unsigned K_DISABLE_IN_FLIGHT = 23;
  localparam int unsigned KINDS = 24;

  typedef struct packed {
    logic [31:0] id;
    logic [31:0] value;
  } trail_t;

  typedef struct packed {
    logic [31:0] id;
    logic [31:0] due;
  } due_t;

  typedef struct packed {
    logic [PORT_CHAN_W-1:0] channel;
    logic [SEQ_BITS-1:0]    seq;
    logic [31:0]            index;
    hly_track_res_t         res;
    logic                   straddle;
    hly_track_res_t         res_new;
  } expected_t;

  logic                                             clk;
  logic                                             rst_n;
  hly_chan_cfg_t  [PORT_CHANNELS-1:0]               chan;
  logic                                             in_valid;
  hly_track_req_t                                   in_req;
  logic                                             in_ready;
  logic                                             out_valid;
  hly_track_res_t                                   out_res;
  logic                                             out_ready;
  logic           [PORT_CHANNELS-1:0][SEQ_BITS-1:0] expect_seq;

  string                                            test_name;
  bit                                               trace;
  int                                               errors;
  int unsigned                                      ready_pct;
  int unsigned                                      cycle;

  // Model state
  logic           [     SEQ_BITS-1:0]               model_e      [PORT_CHANNELS];
  logic           [       WINDOW-1:0]               model_map    [PORT_CHANNELS];
  logic           [       WINDOW-1:0]               model_hist   [PORT_CHANNELS];
  logic           [PORT_CHANNELS-1:0]               en_seen;

  // Scoreboard
  expected_t                                        pending      [            $];
  int unsigned                                      outstanding  [PORT_CHANNELS];
  int unsigned                                      accepted;
  int unsigned                                      retired;
  hly_track_res_t                                   last_res     [PORT_CHANNELS];
  int unsigned                                      last_cfg     [PORT_CHANNELS];
  int unsigned                                      last_accept;

  // E trail per channel: the states o_expect may show, oldest first
  trail_t                                           trail        [PORT_CHANNELS] [$];
  due_t                                             dues         [PORT_CHANNELS] [$];
  logic           [             31:0]               floor_id     [PORT_CHANNELS];
  logic           [             31:0]               next_id      [PORT_CHANNELS];
  logic           [             31:0]               pending_id   [PORT_CHANNELS] [$];

  // Resync with requests of the channel in flight
  logic           [PORT_CHANNELS-1:0]               straddling;
  logic           [PORT_CHANNELS-1:0]               switched;
  logic           [             31:0]               straddle_id  [PORT_CHANNELS];

  // Output hold check
  logic                                             out_held;
  hly_track_res_t                                   out_res_held;

  // Coverage
  int unsigned                                      class_count  [      CLASSES];
  int unsigned                                      drop_count   [           16];
  int unsigned                                      kind_count   [        KINDS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hly_stash_track #(
      .WINDOW(WINDOW)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_chan  (chan),
      .i_valid (in_valid),
      .i_req   (in_req),
      .o_ready (in_ready),
      .o_valid (out_valid),
      .o_res   (out_res),
      .i_ready (out_ready),
      .o_expect(expect_seq)
  );

  // ==========================================================================
  // Reporting
  // ==========================================================================

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string res_text(input hly_track_res_t res);
    return $sformatf("class %0d drop %0d lost %0d", res.cls, res.drop, res.lost);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  function automatic void model_load(input int unsigned c, input logic [31:0] start);
    model_e[c]    = start;
    model_map[c]  = '0;
    model_hist[c] = '0;
  endfunction

  // Map and history move as one vector, history in the low half
  function automatic void model_advance(input int unsigned c, input logic [31:0] step);
    logic [2*WINDOW-1:0] both;
    logic [SEQ_BITS-1:0] old_e;
    both = {model_map[c], model_hist[c]};
    if (step >= 2 * WINDOW) begin
      both = '0;
    end else begin
      both = both >> step;
    end
    {model_map[c], model_hist[c]} = both;
    old_e = model_e[c];
    model_e[c] = model_e[c] + step;
    if (model_e[c] < old_e) kind_count[K_WRAP]++;
  endfunction

  function automatic void model_settle(input int unsigned c);
    while (model_map[c][0]) model_advance(c, 32'd1);
  endfunction

  function automatic hly_track_res_t model_classify(input int unsigned c, input logic [31:0] seq,
                                                    input hly_drop_e fault,
                                                    output int unsigned kind);
    hly_track_res_t        res;
    logic           [31:0] distance;
    logic           [31:0] step;
    logic           [31:0] marked;
    int unsigned           bit_index;
    res = '0;
    distance = seq - model_e[c];

    if (fault != DROP_NONE) begin
      res.cls  = CLASS_CORRUPT;
      res.drop = fault;
      kind     = K_CORRUPT;
    end else if (distance < WINDOW) begin
      bit_index = int'(distance);
      if (model_map[c][bit_index]) begin
        res.cls  = CLASS_DUP;
        res.drop = DROP_DUP;
        kind     = K_DUP_MAP;
      end else begin
        res.cls                 = CLASS_GOOD;
        res.drop                = DROP_NONE;
        kind                    = (distance == 0) ? K_GOOD_NEXT : K_GOOD_AHEAD;
        model_map[c][bit_index] = 1'b1;
        model_settle(c);
      end
    end else if (distance >= HIST_BASE) begin
      bit_index = int'(distance - HIST_BASE);
      if (model_hist[c][bit_index]) begin
        res.cls  = CLASS_DUP;
        res.drop = DROP_DUP;
        kind     = K_DUP_HIST;
      end else begin
        res.cls  = CLASS_LATE;
        res.drop = DROP_LATE;
        kind     = K_LATE_HIST;
      end
    end else if (distance < HALF) begin
      step   = distance - (WINDOW - 1);
      marked = 0;
      for (int unsigned idx = 0; idx < WINDOW; idx++) begin
        if (idx < step && model_map[c][idx]) marked++;
      end
      res.cls = CLASS_GAP;
      res.drop = DROP_NONE;
      res.lost = step - marked;
      kind     = (distance == HALF - 1) ? K_GAP_MAX : (distance >= 4 * WINDOW) ? K_GAP_FAR : K_GAP_SHORT;
      model_advance(c, step);
      model_map[c][WINDOW-1] = 1'b1;
      if (model_map[c][0]) kind = K_GAP_ADVANCE;
      model_settle(c);
    end else begin
      res.cls  = CLASS_LATE;
      res.drop = DROP_LATE;
      kind     = (distance == HALF) ? K_LATE_HALF : K_LATE_OLD;
    end
    return res;
  endfunction

  // ==========================================================================
  // Monitor and scoreboard
  // ==========================================================================

  // Everything is sampled at the falling edge, where inputs and outputs are
  // stable, and stands for the handshakes of the next rising edge.
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < PORT_CHANNELS; c++) begin
        model_load(c, '0);
        trail[c].delete();
        dues[c].delete();
        pending_id[c].delete();
        trail[c].push_back('{id: 0, value: '0});
        floor_id[c]    = 0;
        next_id[c]     = 1;
        outstanding[c] = 0;
      end
      en_seen    = '0;
      straddling = '0;
      switched   = '0;
      out_held = 1'b0;
      pending.delete();
    end else begin
      cycle++;
      check_signals();
      for (int unsigned c = 0; c < PORT_CHANNELS; c++) check_expect(c);
      sample_chan();
      if (in_valid && in_ready) sample_request();
      if (out_valid && out_ready) sample_result();
      out_held     = out_valid && !out_ready;
      out_res_held = out_res;
      if (out_held) kind_count[K_STALL]++;
    end
  end

  task automatic check_signals();
    string held;
    string now;
    if ($isunknown(in_ready) || $isunknown(out_valid)) begin
      fail($sformatf("o_ready %b o_valid %b unknown", in_ready, out_valid));
    end
    if (out_valid === 1'b1 && $isunknown(out_res)) fail("o_res unknown while o_valid");
    if ($isunknown(expect_seq)) fail($sformatf("o_expect unknown: %h", expect_seq));
    if (out_held && (out_valid !== 1'b1 || out_res !== out_res_held)) begin
      held = res_text(out_res_held);
      now  = res_text(out_res);
      fail($sformatf("output changed before i_ready: held %s, now valid %b %s", held, out_valid, now
           ));
    end
  endtask

  // o_expect must show one of the trail's states and never fall behind a due one
  task automatic check_expect(input int unsigned c);
    int          match;
    logic [31:0] first;
    logic [31:0] last;
    match = -1;
    for (int idx = 0; idx < trail[c].size(); idx++) begin
      if (trail[c][idx].value == expect_seq[c]) begin
        match = idx;
        while (match + 1 < trail[c].size() && trail[c][match+1].value == expect_seq[c]) begin
          match++;
        end
        break;
      end
    end
    while (dues[c].size() != 0 && dues[c][0].due <= cycle) begin
      if (dues[c][0].id > floor_id[c]) floor_id[c] = dues[c][0].id;
      void'(dues[c].pop_front());
    end
    if (match < 0) begin
      first = trail[c][0].value;
      last  = trail[c][$].value;
      fail($sformatf("ch%0d o_expect %h, expected %h to %h", c, expect_seq[c], first, last));
      return;
    end
    repeat (match) void'(trail[c].pop_front());
    if (trail[c][0].id < floor_id[c]) begin
      first = trail[c][floor_id[c]-trail[c][0].id].value;
      fail($sformatf("ch%0d o_expect %h lags, expected %h", c, expect_seq[c], first));
    end
  endtask

  task automatic push_trail(input int unsigned c, input logic due_now);
    trail[c].push_back('{id: next_id[c], value: model_e[c]});
    if (due_now) begin
      dues[c].push_back('{id: next_id[c], due: cycle + 1 + EXPECT_LAG});
    end else begin
      pending_id[c].push_back(next_id[c]);
    end
    next_id[c]++;
  endtask

  // A resync may meet requests of its channel still in flight. Each of them
  // is classified either before the load, against the old state, or after it,
  // and the switch happens once. The stimulus keeps them far older than the
  // new start, so after the load they are late and change nothing.
  task automatic straddle_begin(input int unsigned c);
    hly_track_res_t res;
    int unsigned    kind;
    straddling[c] = 1'b1;
    switched[c]   = 1'b0;
    foreach (pending[idx]) begin
      if (pending[idx].channel == c) begin
        if (pending[idx].res.cls == CLASS_CORRUPT) begin
          res = pending[idx].res;
        end else begin
          res = model_classify(c, pending[idx].seq, DROP_NONE, kind);
        end
        if (model_e[c] != chan[c].start_seq || model_map[c] != '0 || model_hist[c] != '0) begin
          $fatal(1, "ch%0d request %0d in flight would change the new state", c,
                 pending[idx].index);
        end
        pending[idx].straddle = 1'b1;
        pending[idx].res_new  = res;
      end
    end
    trail[c].push_back('{id: next_id[c], value: model_e[c]});
    straddle_id[c] = next_id[c];
    next_id[c]++;
    kind_count[K_RESYNC_IN_FLIGHT]++;
  endtask

  task automatic sample_chan();
    for (int unsigned c = 0; c < PORT_CHANNELS; c++) begin
      if ((chan[c].en && !en_seen[c]) || chan[c].resync) begin
        if (outstanding[c] != 0 && straddling[c]) begin
          $fatal(1, "ch%0d load with %0d requests of an earlier load in flight", c,
                 outstanding[c]);
        end
        model_load(c, chan[c].start_seq);
        if (outstanding[c] != 0) straddle_begin(c);
        else push_trail(c, 1'b1);
        last_cfg[c] = cycle;
        if (trace) $display("%0d: ch%0d load E %h", cycle, c, chan[c].start_seq);
      end
      // Requests in flight at a disable are classified as if it had not come
      if (!chan[c].en && en_seen[c]) begin
        if (outstanding[c] != 0) kind_count[K_DISABLE_IN_FLIGHT]++;
        last_cfg[c] = cycle;
      end
      en_seen[c] = chan[c].en;
    end
  endtask

  task automatic sample_request();
    expected_t   exp;
    int unsigned c;
    int unsigned kind;
    c = int'(in_req.channel);
    if (straddling[c]) $fatal(1, "ch%0d request before the resync settled", c);
    exp.channel  = in_req.channel;
    exp.seq      = in_req.seq;
    exp.index    = accepted;
    exp.res      = model_classify(c, in_req.seq, in_req.fault, kind);
    exp.straddle = 1'b0;
    exp.res_new  = exp.res;
    last_res[c]  = exp.res;
    pending.push_back(exp);
    outstanding[c]++;
    push_trail(c, 1'b0);
    kind_count[kind]++;
    if (accepted != 0 && cycle - last_accept == 2) kind_count[K_BACK_TO_BACK]++;
    last_accept = cycle;
    accepted++;
    if (trace) begin
      $display("%0d: req %0d ch%0d seq %h fault %0d -> %s, E %h", cycle, exp.index, c, exp.seq,
               in_req.fault, res_text(exp.res), model_e[c]);
    end
  endtask

  task automatic sample_result();
    expected_t      exp;
    hly_track_res_t expected;
    string          got;
    string          want;
    int unsigned    c;
    if (pending.size() == 0) begin
      fail($sformatf("result %s with no request outstanding", res_text(out_res)));
      return;
    end
    exp = pending.pop_front();
    c   = int'(exp.channel);
    outstanding[c]--;
    dues[c].push_back('{id: pending_id[c].pop_front(), due: cycle + 1 + EXPECT_LAG});
    retired++;
    if (exp.straddle) begin
      if (!switched[c] && out_res !== exp.res && out_res === exp.res_new) begin
        switched[c] = 1'b1;
        kind_count[K_SWITCHED]++;
      end
      expected = switched[c] ? exp.res_new : exp.res;
      if (outstanding[c] == 0) begin
        straddling[c] = 1'b0;
        dues[c].push_back('{id: straddle_id[c], due: cycle + 1 + EXPECT_LAG});
      end
    end else begin
      expected = exp.res;
    end
    if (out_res !== expected) begin
      got  = res_text(out_res);
      want = res_text(expected);
      fail($sformatf("req %0d ch%0d seq %h: got %s, expected %s", exp.index, c, exp.seq, got, want
           ));
    end
    class_count[out_res.cls]++;
    drop_count[out_res.drop]++;
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  initial begin
    out_ready = 1'b0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      #1;
      out_ready = ($urandom_range(99) < ready_pct);
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
    for (int unsigned c = 0; c < PORT_CHANNELS; c++) chan[c].resync = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    in_valid = 1'b0;
    repeat (cycles) tick();
  endtask

  // One request, held until taken
  task automatic send(input int unsigned c, input logic [31:0] seq,
                      input hly_drop_e fault = DROP_NONE);
    logic taken;
    in_valid       = 1'b1;
    in_req.channel = PORT_CHAN_W'(c);
    in_req.seq     = seq;
    in_req.fault   = fault;
    do begin
      @(negedge clk);
      taken = in_ready;
      tick();
    end while (!taken);
    in_valid = 1'b0;
    in_req   = hly_track_req_t'({$urandom, $urandom});
  endtask

  task automatic wait_channel(input int unsigned c);
    in_valid = 1'b0;
    while (outstanding[c] != 0) tick();
  endtask

  task automatic drain();
    int unsigned saved;
    saved     = ready_pct;
    ready_pct = 100;
    in_valid  = 1'b0;
    while (pending.size() != 0) tick();
    repeat (4) tick();
    ready_pct = saved;
  endtask

  task automatic reset_dut();
    in_valid = 1'b0;
    rst_n    = 1'b0;
    chan     = '0;
    repeat (3) tick();
    rst_n = 1'b1;
    tick();
  endtask

  // With overlap set the task returns in the pulse's cycle, and the caller's
  // next request goes with the pulse, so it must not be on the same channel.
  task automatic chan_enable(input int unsigned c, input logic [31:0] start,
                             input bit overlap = 1'b0);
    wait_channel(c);
    chan[c].start_seq = start;
    tick();
    chan[c].en = 1'b1;
    kind_count[K_ENABLE]++;
    if (!overlap) tick();
  endtask

  task automatic chan_disable(input int unsigned c, input bit overlap = 1'b0);
    wait_channel(c);
    chan[c].en = 1'b0;
    kind_count[K_DISABLE]++;
    if (!overlap) tick();
  endtask

  task automatic chan_resync(input int unsigned c, input logic [31:0] start,
                             input bit overlap = 1'b0);
    wait_channel(c);
    chan[c].start_seq = start;
    tick();
    chan[c].resync = 1'b1;
    kind_count[K_RESYNC]++;
    if (!overlap) tick();
  endtask

  // A start sequence write that must not move E
  task automatic start_write(input int unsigned c, input logic [31:0] start);
    chan[c].start_seq = start;
    kind_count[K_START_WRITE]++;
  endtask

  // Requests taken at one every two cycles with the output ready
  task automatic check_rate(input int unsigned count, input bit spread);
    int unsigned start;
    int unsigned took;
    int unsigned c;
    int unsigned used  [$];
    for (int unsigned idx = 0; idx < PORT_CHANNELS; idx++) if (chan[idx].en) used.push_back(idx);
    if (used.size() == 0) $fatal(1, "rate check with every channel disabled");
    if (!spread) used = '{used[$urandom_range(used.size()-1)]};
    drain();
    ready_pct = 100;
    tick();
    start = cycle;
    for (int unsigned idx = 0; idx < count; idx++) begin
      c = used[idx%used.size()];
      send(c, model_e[c]);
    end
    took = cycle - start;
    if (took > 2 * count + 4) begin
      fail($sformatf("%0d requests on %0d channels took %0d cycles", count, used.size(), took));
    end
    $display("rate: %0d requests on %0d channels in %0d cycles", count, used.size(), took);
  endtask

  // ==========================================================================
  // Expected values of the directed tests, typed in from the rules
  // ==========================================================================

  task automatic expect_res(input int unsigned c, input hly_class_e cls,
                            input logic [31:0] lost = 0, input longint e = -1);
    string got;
    if (last_res[c].cls != cls || last_res[c].lost != lost) begin
      got = res_text(last_res[c]);
      fail($sformatf("model ch%0d: %s, typed class %0d lost %0d", c, got, cls, lost));
    end
    if (e >= 0 && model_e[c] != 32'(e)) begin
      fail($sformatf("model ch%0d: E %h, typed %h", c, model_e[c], 32'(e)));
    end
  endtask

  `include "tb_track_tests.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors      = 0;
    cycle       = 0;
    accepted    = 0;
    retired     = 0;
    last_accept = 0;
    ready_pct   = 100;
    in_valid    = 1'b0;
    in_req      = '0;
    chan        = '0;
    foreach (class_count[idx]) class_count[idx] = 0;
    foreach (drop_count[idx]) drop_count[idx] = 0;
    foreach (kind_count[idx]) kind_count[idx] = 0;
    foreach (last_cfg[idx]) last_cfg[idx] = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    trace = $test$plusargs("TRACE");

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    tick();

    case (test_name)
      "random":   run_random();
      "directed": run_directed();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    for (int unsigned c = 0; c < PORT_CHANNELS; c++) begin
      if (expect_seq[c] !== model_e[c]) begin
        fail($sformatf("ch%0d o_expect %h at the end, expected %h", c, expect_seq[c], model_e[c]));
      end
    end
    if (pending.size() != 0) fail($sformatf("%0d results missing", pending.size()));
    report();
    if (errors == 0 && retired > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG);
  end

endmodule
