// ============================================================================
// tb_maint.sv : maintenance engine testbench with slice stand-ins
// ============================================================================

// Each slice stand-in lowers its done output the cycle after a walk start and
// raises it again after a random time, holding a random kept count. The
// testbench keeps its own list of the commands it gave and checks every walk
// start, completion pulse, kept sum and busy cycle against it.
module tb_maint;

  import hly_pkg::*;
  import hly_regs_pkg::*;

  localparam int unsigned SLICES = 8;
  localparam int unsigned WATCHDOG = 200000;

  typedef struct {
    logic          commit;
    hly_walk_cmd_t walk;
  } job_t;

  logic                                         clk;
  logic                                         rst_n;
  longint                                       cycle;
  int                                           errors;

  hly_maint_cmd_t                               cmd;
  logic                                         busy;
  logic                                         done;
  logic           [      31:0]                  kept;
  logic                                         cc_valid;
  la_t                                          cc_first;
  la_t                                          cc_last;
  logic                                         cc_ready;
  logic                                         cc_done;
  logic                                         walk_start;
  hly_walk_cmd_t                                walk;
  logic           [SLICES-1:0]                  walk_done;
  logic           [SLICES-1:0][WALK_KEPT_W-1:0] walk_kept;

  job_t                                         jobs           [     $];
  job_t                                         running;
  logic                                         walk_open;
  int unsigned                                  kept_sum;
  int unsigned                                  done_pulses;
  int unsigned                                  cc_done_pulses;
  int unsigned                                  cc_taken;
  int unsigned                                  walks;
  int unsigned                                  idle_dones;
  int unsigned                                  walk_wait      [SLICES];
  int unsigned                                  walk_len_max;

  hly_maint #(
      .SLICES(SLICES)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cmd       (cmd),
      .o_busy      (busy),
      .o_done      (done),
      .o_kept      (kept),
      .i_cc_valid  (cc_valid),
      .i_cc_first  (cc_first),
      .i_cc_last   (cc_last),
      .o_cc_ready  (cc_ready),
      .o_cc_done   (cc_done),
      .o_walk_start(walk_start),
      .o_walk      (walk),
      .i_walk_done (walk_done),
      .i_walk_kept (walk_kept)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG)
      $fatal(1, "watchdog: maintenance test not finished after %0d cycles", cycle);
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("%0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Slice stand-ins
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_done <= '1;
      walk_kept <= '0;
      foreach (walk_wait[s]) walk_wait[s] = 0;
    end else begin
      for (int unsigned s = 0; s < SLICES; s++) begin
        if (walk_start) begin
          walk_done[s] <= 1'b0;
          walk_kept[s] <= WALK_KEPT_W'($urandom_range(5000));
          walk_wait[s] = $urandom_range(walk_len_max, 1);
        end else if (!walk_done[s]) begin
          walk_wait[s]--;
          if (walk_wait[s] == 0) walk_done[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Checks of the engine's outputs against the job list
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (walk_start) begin
        walks++;
        if (walk_open) fail("walk started while another runs");
        if (jobs.size() == 0) begin
          fail("walk started with no command given");
        end else begin
          running = jobs.pop_front();
          if (walk !== running.walk) begin
            fail($sformatf("walk %p, expected %p", walk, running.walk));
          end
        end
        walk_open = 1'b1;
        kept_sum  = 0;
      end
      if (walk_open && !walk_start && walk !== running.walk) begin
        fail($sformatf("walk command %p changed while the walk runs", walk));
      end
      if (walk_open && !walk_start && walk_done == '1) begin
        walk_open = 1'b0;
        for (int unsigned s = 0; s < SLICES; s++) kept_sum += walk_kept[s];
      end
      if ((walk_open || walk_done != '1) && !busy) fail("engine not busy while a walk runs");
      if (done) begin
        done_pulses++;
        if (walk_open) fail("MAINT_DONE while the walk runs");
      end
      if (cc_done) begin
        cc_done_pulses++;
        if (walk_open) fail("commit clean done while the walk runs");
      end
      if (cc_valid && cc_ready) cc_taken++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic hly_maint_cmd_t random_cmd();
    hly_maint_cmd_t value;
    value.start = 1'b1;
    value.op    = hly_maint_op_e'($urandom_range(3, 1));
    value.scope = hly_maint_scope_e'($urandom_range(2));
    value.part  = part_t'($urandom);
    value.first = la_t'({$urandom, $urandom});
    value.last  = la_t'({$urandom, $urandom});
    return value;
  endfunction

  function automatic hly_walk_cmd_t walk_of(input hly_maint_cmd_t value);
    return
    '{
        op: hly_walk_op_e'(value.op),
        scope: hly_walk_scope_e'(value.scope),
        part: value.part,
        first: value.first,
        last: value.last
    }
    ;
  endfunction

  // A user command as the register unit gives it: a one-cycle pulse, only
  // when the engine is not busy
  task automatic user_cmd(input hly_maint_cmd_t value, output int unsigned dones_before);
    while (busy) @(posedge clk);
    dones_before = done_pulses;
    cmd <= value;
    if (value.op != MAINT_OP_NONE && value.scope != MAINT_SCOPE_RSVD)
      jobs.push_back('{commit: 1'b0, walk: walk_of(value)});
    @(posedge clk);
    cmd.start <= 1'b0;
  endtask

  task automatic wait_done(input int unsigned target, input int unsigned limit, input string what);
    int unsigned count;
    count = 0;
    while (done_pulses < target && count < limit) begin
      @(posedge clk);
      count++;
    end
    if (done_pulses < target) fail($sformatf("%s: no MAINT_DONE within %0d cycles", what, limit));
  endtask

  task automatic commit_range(input la_t first, input la_t last);
    cc_valid <= 1'b1;
    cc_first <= first;
    cc_last  <= last;
    jobs.push_back(
        '{commit: 1'b1,
        walk: '{op: WALK_CLEAN_INV, scope: WALK_RANGE, part: '0, first: first, last: last}});
    @(posedge clk);
    while (!cc_ready) @(posedge clk);
    cc_valid <= 1'b0;
  endtask

  initial begin
    int unsigned    prior;
    int unsigned    target;
    hly_maint_cmd_t value;
    errors         = 0;
    cycle          = 0;
    walk_open      = 1'b0;
    done_pulses    = 0;
    cc_done_pulses = 0;
    cc_taken       = 0;
    walks          = 0;
    walk_len_max   = 200;
    cmd            = '0;
    cc_valid       = 1'b0;
    cc_first       = '0;
    cc_last        = '0;
    rst_n          = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (busy || done || cc_done || walk_start) fail("engine active after reset");

    // User operations one after another, each with its kept sum
    for (int unsigned round = 0; round < 40; round++) begin
      user_cmd(random_cmd(), prior);
      wait_done(prior + 1, 2000, "user operation");
      @(posedge clk);
      if (kept !== 32'(kept_sum))
        fail($sformatf("MAINT_KEPT %0d, sum of the slices %0d", kept, kept_sum));
    end

    // OP 0 and SCOPE 3 walk nothing and complete at once
    for (int unsigned round = 0; round < 4; round++) begin
      value = random_cmd();
      if (round % 2 == 0) value.op = MAINT_OP_NONE;
      else value.scope = MAINT_SCOPE_RSVD;
      prior = walks;
      user_cmd(value, target);
      wait_done(target + 1, 4, "command with nothing to walk");
      @(posedge clk);
      if (walks != prior) fail("walk started for a command with nothing to walk");
      if (kept !== '0) fail($sformatf("MAINT_KEPT %0d after a command with nothing to walk", kept));
    end

    // Commit ranges: each waits for a running user operation, sets neither
    // MAINT_DONE nor MAINT_KEPT, and is done once
    for (int unsigned round = 0; round < 20; round++) begin
      target = done_pulses;
      if (round % 2 == 0) begin
        user_cmd(random_cmd(), prior);
        target = prior + 1;
        repeat ($urandom_range(30)) @(posedge clk);
      end
      prior = cc_done_pulses;
      value = random_cmd();
      commit_range(value.first, value.last);
      while (cc_done_pulses == prior) @(posedge clk);
      if (done_pulses != target) fail("commit clean changed the MAINT_DONE count");
    end

    // A START in the cycle after the engine takes a commit range waits for it
    for (int unsigned round = 0; round < 10; round++) begin
      while (busy) @(posedge clk);
      value = random_cmd();
      prior = done_pulses;
      fork
        commit_range(la_t'(round), la_t'(round + 1000));
        begin
          @(posedge clk iff (cc_valid && cc_ready));
          cmd <= value;
          jobs.push_back('{commit: 1'b0, walk: walk_of(value)});
          @(posedge clk);
          cmd.start <= 1'b0;
        end
      join
      wait_done(prior + 1, 4000, "START behind a commit range");
    end

    repeat (10) @(posedge clk);
    if (jobs.size() != 0) fail($sformatf("%0d commands never walked", jobs.size()));
    if (cc_done_pulses != cc_taken)
      fail($sformatf("%0d commit ranges taken, %0d done", cc_taken, cc_done_pulses));
    $display("maint: %0d walks, %0d MAINT_DONE, %0d commit ranges, %0d errors", walks, done_pulses,
             cc_done_pulses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
