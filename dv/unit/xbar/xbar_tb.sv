// ============================================================================
// xbar_tb.sv : crossbar smoke testbench with slice stand-ins
// ============================================================================

module xbar_tb;
  import hly_pkg::*;

  localparam int unsigned SLICES = TEST_SLICES;
  localparam int unsigned SETS = TEST_SETS;
  localparam int unsigned SB = $clog2(SLICES);
  localparam int unsigned XB = $clog2(SETS);
  localparam int unsigned LAT_PROBES = 12;
  localparam int unsigned PER_SOURCE = 600;
  localparam int unsigned STREAM_REQS = 300;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned HOT_LINES = 8;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic                   clk;
  logic                   rst_n;
  hly_cfg_t               cfg;

  logic     [SOURCES-1:0] req_valid;
  hly_req_t [SOURCES-1:0] req;
  logic     [SOURCES-1:0] req_ready;
  logic     [ SLICES-1:0] host_valid;
  hly_req_t [ SLICES-1:0] host_req;
  logic     [ SLICES-1:0] host_ready;
  logic     [ SLICES-1:0] stash_valid;
  hly_req_t [ SLICES-1:0] stash_req;
  logic     [ SLICES-1:0] stash_ready;
  logic     [ SLICES-1:0] slc_rsp_valid;
  hly_rsp_t [ SLICES-1:0] slc_rsp;
  logic     [ SLICES-1:0] slc_rsp_ready;
  logic     [SOURCES-1:0] rsp_valid;
  hly_rsp_t [    SOURCES-1:0] rsp;
  hly_rsp_t [      HOSTS-1:0] host_rsp;
  hly_ack_t [STASH_PORTS-1:0] stash_rsp;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  hly_xbar #(
      .SLICES(SLICES),
      .SETS  (SETS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_age_limit    (cfg.age_limit),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .o_req_ready    (req_ready),
      .o_host_valid   (host_valid),
      .o_host_req     (host_req),
      .i_host_ready   (host_ready),
      .o_stash_valid  (stash_valid),
      .o_stash_req    (stash_req),
      .i_stash_ready  (stash_ready),
      .i_slc_rsp_valid(slc_rsp_valid),
      .i_slc_rsp      (slc_rsp),
      .o_slc_rsp_ready(slc_rsp_ready),
      .o_rsp_valid    (rsp_valid),
      .o_rsp          (host_rsp),
      .o_stash_rsp    (stash_rsp)
  );

  // A stash port's acknowledgement carries no data, which is taken from the
  // response register behind it
  always_comb begin
    rsp[HOSTS-1:0] = host_rsp;
    for (int unsigned port = 0; port < STASH_PORTS; port++) begin
      rsp[SRC_STASH+port]     = u_dut.rsp_r[SRC_STASH+port];
      rsp[SRC_STASH+port].src = stash_rsp[port].src;
      rsp[SRC_STASH+port].tag = stash_rsp[port].tag;
      rsp[SRC_STASH+port].err = stash_rsp[port].err;
    end
  end

  // ==========================================================================
  // Reference slice hash
  // ==========================================================================

  // Folds the tag SB bits at a time, independently of the unit's bit loop
  function automatic int unsigned ref_slice(la_t la);
    longint unsigned tag_bits;
    int unsigned     fold;
    if (SB == 0) begin
      return 0;
    end
    tag_bits = 64'(la) >> (SB + XB);
    fold     = 0;
    while (tag_bits != 0) begin
      fold ^= int'(tag_bits & 64'(SLICES - 1));
      tag_bits >>= SB;
    end
    return (int'(la) & (SLICES - 1)) ^ fold;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  hly_req_t                      expect_q     [  SOURCES]    [SLICES]       [$];
  hly_rsp_t                      rsp_expect   [  SOURCES]    [int unsigned];
  hly_rsp_t                      slice_rsp_q  [   SLICES]    [     $];
  int unsigned                   sent         [  SOURCES];
  int unsigned                   answered     [  SOURCES];
  int unsigned                   arrived      [   SLICES]    [     2];
  int unsigned                   next_id;
  longint unsigned               cycle;
  longint unsigned               req_time     [int unsigned];
  longint unsigned               rsp_time     [int unsigned];
  bit                            probe_mode;
  bit                            full_mode;
  int unsigned                   quota;
  int unsigned                   probe_src;
  int unsigned                   lat_checks;
  int unsigned                   ready_pct;
  la_t                           hot_la       [HOT_LINES];

  // Source stimulus
  logic            [SOURCES-1:0] src_busy;
  logic            [ SLICES-1:0] slc_rsp_busy;

  function automatic int unsigned req_id(hly_req_t line_req);
    return line_req.data[31:0];
  endfunction

  function automatic hly_req_t make_req(int unsigned src);
    hly_req_t line_req;
    line_req.src = src_t'(src);
    line_req.tag = tag_t'($urandom);
    line_req.op  = hly_op_e'($urandom_range(4, 0));
    if ($urandom_range(3, 0) == 0) begin
      line_req.la = hot_la[$urandom_range(HOT_LINES-1, 0)];
    end else begin
      line_req.la = {$urandom, $urandom} & {LA_W{1'b1}};
    end
    // Every source on a slice of its own, to measure the full rate
    if (full_mode) begin
      line_req.la ^= la_t'(ref_slice(line_req.la) ^ (src % SLICES));
    end
    line_req.mask = {$urandom, $urandom};
    for (int word = 0; word < LINE_W / 32; word++) begin
      line_req.data[word*32+:32] = $urandom;
    end
    line_req.data[31:0] = next_id;
    line_req.part       = part_t'($urandom);
    line_req.nt         = 1'($urandom);
    line_req.iso        = ($urandom_range(7, 0) == 0);
    next_id++;
    return line_req;
  endfunction

  // A request as a slice sees it: reads come without line data
  function automatic hly_req_t slice_view(hly_req_t line_req);
    if (line_req.op != OP_WRITE && line_req.op != OP_BYP_WRITE) begin
      line_req.mask = '1;
      line_req.data = '0;
    end
    return line_req;
  endfunction

  // The answer a stand-in slice gives, derived from the request alone
  function automatic hly_rsp_t answer_of(hly_req_t line_req);
    hly_rsp_t line_rsp;
    line_rsp.src  = line_req.src;
    line_rsp.tag  = line_req.tag;
    line_rsp.data = ~line_req.data;
    line_rsp.err  = line_req.data[0] ^ line_req.data[5];
    return line_rsp;
  endfunction

  // The request is known by its place in the source's order, because a read
  // carries no data to hold its id
  task automatic check_arrival(int unsigned slc, int unsigned cls, hly_req_t line_req);
    int unsigned src;
    int unsigned id;
    hly_req_t    sent_req;
    src = int'(line_req.src);
    if (src >= SOURCES) begin
      $error("slice %0d: request with source %0d", slc, src);
      return;
    end
    if ((cls == 1) != (src >= HOSTS)) begin
      $error("slice %0d: source %0d arrived on the wrong class", slc, src);
    end
    if (ref_slice(line_req.la) != slc) begin
      $error("slice %0d: line %h belongs to slice %0d", slc, line_req.la, ref_slice(line_req.la));
    end
    if (expect_q[src][slc].size() == 0) begin
      $error("slice %0d: unexpected request from source %0d", slc, src);
      return;
    end
    sent_req = expect_q[src][slc].pop_front();
    id = req_id(sent_req);
    if (slice_view(sent_req) != line_req) begin
      $error("slice %0d: source %0d sent id %0d next, got another request", slc, src, id);
    end
    if (probe_mode) begin
      if (cycle - req_time[id] != 2) begin
        $error("request latency %0d cycles, expected 2", cycle - req_time[id]);
      end
      lat_checks++;
    end
    arrived[slc][cls]++;
    slice_rsp_q[slc].push_back(answer_of(sent_req));
    rsp_expect[src][id] = answer_of(sent_req);
  endtask

  // ==========================================================================
  // Sampling at the rising edge
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int unsigned src = 0; src < SOURCES; src++) begin
        if (req_valid[src] && req_ready[src]) begin
          expect_q[src][ref_slice(req[src].la)].push_back(req[src]);
          req_time[req_id(req[src])] = cycle;
          sent[src]++;
          src_busy[src] = 1'b0;
        end
      end
      for (int unsigned slc = 0; slc < SLICES; slc++) begin
        if (host_valid[slc] && host_ready[slc]) begin
          check_arrival(slc, 0, host_req[slc]);
        end
        if (stash_valid[slc] && stash_ready[slc]) begin
          check_arrival(slc, 1, stash_req[slc]);
        end
        if (slc_rsp_valid[slc] && slc_rsp_ready[slc]) begin
          rsp_time[~slc_rsp[slc].data[31:0]] = cycle;
          void'(slice_rsp_q[slc].pop_front());
          slc_rsp_busy[slc] = 1'b0;
        end
      end
      for (int unsigned src = 0; src < SOURCES; src++) begin
        if (rsp_valid[src]) begin
          int unsigned id;
          id = ~rsp[src].data[31:0];
          if (rsp[src].src != src_t'(src)) begin
            $error("source %0d: response for source %0d", src, rsp[src].src);
          end else if (!rsp_expect[src].exists(id)) begin
            $error("source %0d: response id %0d not expected", src, id);
          end else begin
            if (rsp_expect[src][id] != rsp[src]) begin
              $error("source %0d: response id %0d payload differs", src, id);
            end
            if (probe_mode) begin
              if (cycle - rsp_time[id] != 2) begin
                $error("response latency %0d cycles, expected 2", cycle - rsp_time[id]);
              end
              lat_checks++;
            end
            rsp_expect[src].delete(id);
            answered[src]++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Driving at the falling edge
  // ==========================================================================

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned src = 0; src < SOURCES; src++) begin
        if (!src_busy[src]) begin
          if (probe_mode ? (src == probe_src) : (sent[src] < quota && (full_mode || $urandom_range(
                  3, 0
              ) != 0))) begin
            req[src]      = make_req(src);
            src_busy[src] = 1'b1;
            probe_src     = SOURCES;
          end
        end
      end
      for (int unsigned slc = 0; slc < SLICES; slc++) begin
        host_ready[slc]  = probe_mode || full_mode || ($urandom_range(99, 0) < ready_pct);
        stash_ready[slc] = probe_mode || full_mode || ($urandom_range(99, 0) < ready_pct);
        if (!slc_rsp_busy[slc] && slice_rsp_q[slc].size() != 0 &&
            (probe_mode || full_mode || $urandom_range(
                3, 0
            ) != 0)) begin
          slc_rsp[slc]      = slice_rsp_q[slc][0];
          slc_rsp_busy[slc] = 1'b1;
        end
      end
      req_valid     = src_busy;
      slc_rsp_valid = slc_rsp_busy;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  function automatic bit all_done();
    for (int unsigned src = 0; src < SOURCES; src++) begin
      if (sent[src] < quota || answered[src] != sent[src]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    cfg           = '0;
    cfg.age_limit = 8'd16;
    rst_n         = 1'b0;
    req_valid     = '0;
    req           = '0;
    host_ready    = '0;
    stash_ready   = '0;
    slc_rsp_valid = '0;
    slc_rsp       = '0;
    src_busy      = '0;
    slc_rsp_busy  = '0;
    cycle         = 0;
    next_id       = 0;
    lat_checks    = 0;
    ready_pct     = 70;
    probe_mode    = 1'b1;
    full_mode     = 1'b0;
    quota         = PER_SOURCE;
    probe_src     = SOURCES;
    for (int unsigned src = 0; src < SOURCES; src++) begin
      sent[src]     = 0;
      answered[src] = 0;
    end
    for (int unsigned slc = 0; slc < SLICES; slc++) begin
      arrived[slc][0] = 0;
      arrived[slc][1] = 0;
    end
    for (int unsigned line = 0; line < HOT_LINES; line++) begin
      hot_la[line] = {$urandom, $urandom} & {LA_W{1'b1}};
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Latency of single requests through empty queues
    for (int unsigned probe = 0; probe < LAT_PROBES; probe++) begin
      int unsigned done_before;
      done_before = answered[probe%SOURCES];
      probe_src   = probe % SOURCES;
      wait (answered[probe%SOURCES] == done_before + 1);
      repeat (3) @(posedge clk);
    end
    if (lat_checks != 2 * LAT_PROBES) begin
      $error("%0d latency checks ran, expected %0d", lat_checks, 2 * LAT_PROBES);
    end
    for (int unsigned src = 0; src < SOURCES; src++) begin
      sent[src]     = 0;
      answered[src] = 0;
    end

    // Random traffic, with phases of heavy slice backpressure
    @(negedge clk);
    probe_mode = 1'b0;
    fork
      begin
        while (!all_done()) begin
          repeat (200) @(posedge clk);
          ready_pct = (ready_pct == 70) ? 15 : 70;
        end
      end
    join_none
    while (!all_done()) @(posedge clk);
    repeat (10) @(posedge clk);

    // Full rate, one slice per source, no backpressure
    if (SLICES >= SOURCES) begin
      longint unsigned start;
      for (int unsigned src = 0; src < SOURCES; src++) begin
        sent[src]     = 0;
        answered[src] = 0;
      end
      quota = STREAM_REQS;
      @(negedge clk);
      full_mode = 1'b1;
      start     = cycle;
      while (!all_done()) @(posedge clk);
      if (cycle - start > STREAM_REQS + 8) begin
        $error("%0d requests a source took %0d cycles at full rate", STREAM_REQS, cycle - start);
      end
      $display("full rate: %0d requests a source in %0d cycles", STREAM_REQS, cycle - start);
      full_mode = 1'b0;
      repeat (10) @(posedge clk);
    end

    for (int unsigned src = 0; src < SOURCES; src++) begin
      for (int unsigned slc = 0; slc < SLICES; slc++) begin
        if (expect_q[src][slc].size() != 0) begin
          $error("source %0d slice %0d: %0d requests never arrived", src, slc,
                 expect_q[src][slc].size());
        end
      end
      if (rsp_expect[src].num() != 0) begin
        $error("source %0d: %0d responses missing", src, rsp_expect[src].num());
      end
    end
    for (int unsigned slc = 0; slc < SLICES; slc++) begin
      if (arrived[slc][0] == 0 || arrived[slc][1] == 0) begin
        $error("slice %0d saw %0d host and %0d stash requests", slc, arrived[slc][0],
               arrived[slc][1]);
      end
    end
    $display("requests %0d, latency checks %0d", next_id, lat_checks);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: no completion after %0d cycles", WATCHDOG);
  end

endmodule
