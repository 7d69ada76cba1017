// ============================================================================
// tb_fifo_check.sv : one FIFO of any kind against a queue model
// ============================================================================

module tb_fifo_check #(
    parameter string       KIND   = "fifo",
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 2,
    parameter bit          BYPASS = 1'b0,
    parameter bit          RESETS = 1'b0,
    parameter int unsigned PERIOD = 40,
    parameter int unsigned CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  typedef logic [WIDTH-1:0] data_t;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // Pops stop this many cycles before each reset, so that the reset meets a
  // full FIFO whose head is held
  localparam int unsigned HOLD_CYCLES = DEPTH + 4;

  // The register file needs two more cycles to drain, and runs phases at
  // full rate on both sides unless it is being reset
  localparam int unsigned DRAIN_CYCLES = (KIND == "rf") ? DEPTH + 4 : DEPTH + 2;
  localparam bit FULL_RATE = (KIND == "rf") && !RESETS;

  typedef struct {
    data_t data;
    int    pushed;
  } entry_t;

  logic                    pulse_n;
  logic                    fifo_rst_n;
  logic                    push_valid;
  data_t                   push_data;
  logic                    push_ready;
  logic                    pop_valid;
  data_t                   pop_data;
  logic                    pop_ready;
  logic        [CNT_W-1:0] count;

  string                   name;
  entry_t                  model          [$];
  int                      cycle;
  int                      front_from;
  logic                    push_fire;
  logic                    pop_fire;
  logic                    was_reset;
  int unsigned             push_pct;
  int unsigned             pop_pct;

  // Traffic counts
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             bypassed;
  int unsigned             push_pop_same;
  int unsigned             full_cycles;
  int unsigned             empty_cycles;
  int unsigned             pop_streak;
  int unsigned             longest_streak;
  int unsigned             resets;
  int unsigned             held_resets;

  assign fifo_rst_n = i_rst_n && pulse_n;

  // ==========================================================================
  // FIFO under test
  // ==========================================================================

  if (KIND == "fifo") begin : g_fifo
    hly_fifo #(
        .T     (data_t),
        .DEPTH (DEPTH),
        .BYPASS(BYPASS)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (fifo_rst_n),
        .i_push_valid(push_valid),
        .i_push_data (push_data),
        .o_push_ready(push_ready),
        .o_pop_valid (pop_valid),
        .o_pop_data  (pop_data),
        .i_pop_ready (pop_ready),
        .o_count     (count)
    );
  end else if (KIND == "reg") begin : g_reg
    hly_fifo_reg #(
        .T    (data_t),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (fifo_rst_n),
        .i_push_valid(push_valid),
        .i_push_data (push_data),
        .o_push_ready(push_ready),
        .o_pop_valid (pop_valid),
        .o_pop_data  (pop_data),
        .i_pop_ready (pop_ready),
        .o_next_valid(),
        .o_next_data (),
        .o_count     (count)
    );
  end else if (KIND == "rf") begin : g_rf
    hly_fifo_rf #(
        .T    (data_t),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (i_clk),
        .i_rst_n     (fifo_rst_n),
        .i_push_valid(push_valid),
        .i_push_data (push_data),
        .o_push_ready(push_ready),
        .o_pop_valid (pop_valid),
        .o_pop_data  (pop_data),
        .i_pop_ready (pop_ready),
        .o_count     (count)
    );

    final begin
      if (u_dut.u_rf.USE_MACRO) begin
        $display("%s: %0d by %0d macro tiles", name, u_dut.u_rf.ROWS, u_dut.u_rf.COLS);
      end
    end
  end else begin : g_unknown
    initial $fatal(1, "unknown FIFO kind %s", KIND);
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic data_t random_word();
    data_t word;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      word = data_t'({word, $urandom});
    end
    return word;
  endfunction

  // A push is held until it is taken. The reset is driven at the clock edge,
  // as the top-level testbench drives it, so that it is released before the
  // assertions of that edge run.
  initial begin
    o_done         = 1'b0;
    o_errors       = 0;
    pulse_n        = 1'b1;
    push_valid     = 1'b0;
    push_data      = '0;
    pop_ready      = 1'b0;
    was_reset      = 1'b0;
    front_from     = 0;
    push_pct       = 60;
    pop_pct        = 60;
    pushes         = 0;
    pops           = 0;
    bypassed       = 0;
    push_pop_same  = 0;
    full_cycles    = 0;
    empty_cycles   = 0;
    pop_streak     = 0;
    longest_streak = 0;
    resets         = 0;
    held_resets    = 0;

    @(posedge i_clk iff i_rst_n);
    #1;
    name = $sformatf("%s D%0d W%0d B%0d%s", KIND, DEPTH, WIDTH, BYPASS, RESETS ? " resets" : "");

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Rate phases: drain, fill, balanced, full rate
      if (!RESETS && cycle % 500 == 0) begin
        if (FULL_RATE && cycle % 2000 == 1500) begin
          push_pct = 100;
          pop_pct  = 100;
        end else begin
          push_pct = $urandom_range(10, 100);
          pop_pct  = $urandom_range(10, 100);
        end
      end
      if (!push_valid || push_ready) begin
        push_valid = ($urandom_range(99) < push_pct);
        push_data  = random_word();
      end
      pop_ready = (!RESETS || cycle % PERIOD < PERIOD - HOLD_CYCLES) &&
          ($urandom_range(99) < pop_pct);
      #1;
      check_outputs();
      @(posedge i_clk);
      update_model();
      if (RESETS) begin
        pulse_n <= (cycle % PERIOD != PERIOD - 2);
      end
      #1;
    end

    // Drain
    if (!RESETS) begin
      push_valid = 1'b0;
      pop_ready  = 1'b1;
      repeat (DRAIN_CYCLES) begin
        #1;
        check_outputs();
        @(posedge i_clk);
        update_model();
        cycle++;
        #1;
      end
      if (model.size() != 0) begin
        $error("%s: %0d entries left after drain", name, model.size());
        o_errors++;
      end
    end

    // Traffic
    // Two entries cover the two-cycle turn, so only deeper queues run at full rate
    if (pushes < CYCLES / 8 || pops < CYCLES / 8 || (BYPASS && bypassed == 0) ||
        (KIND == "rf" && (full_cycles == 0 || empty_cycles == 0 || push_pop_same == 0)) ||
        (FULL_RATE && DEPTH >= 3 && longest_streak < 4 * DEPTH) ||
        (RESETS && (resets < CYCLES / PERIOD - 1 || held_resets < resets / 2))) begin
      $error("%s: too little traffic", name);
      o_errors++;
    end
    $display("%s: %0d pushes, %0d pops, %0d bypassed, %0d push with pop", name, pushes, pops,
             bypassed, push_pop_same);
    $display("%s: %0d cycles full, %0d empty, longest pop run %0d", name, full_cycles,
             empty_cycles, longest_streak);
    if (RESETS) begin
      $display("%s: %0d resets, %0d with a held head", name, resets, held_resets);
    end
    o_done = 1'b1;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Head timing of the register file: an entry pushed in cycle t can be at
  // the head in cycle t+2, and the next entry follows the cycle after a pop,
  // so a full queue drains at one a cycle
  function automatic logic expect_valid();
    if (KIND == "rf") begin
      return (model.size() != 0) && (cycle >= model[0].pushed + 2) && (cycle >= front_from);
    end
    return (model.size() != 0) || (BYPASS && push_valid);
  endfunction

  // Outputs against the model before the edge. The registered head has no
  // timing in the model, so only its reset, order and data are checked.
  task automatic check_outputs();
    logic valid_expected;
    valid_expected = expect_valid();
    push_fire = push_valid && push_ready;
    pop_fire = pop_valid && pop_ready;
    if (int'(count) != model.size()) begin
      $error("%s: count %0d, model %0d", name, count, model.size());
      o_errors++;
    end
    if (push_ready != (model.size() < DEPTH)) begin
      $error("%s: push ready %0b with %0d stored", name, push_ready, model.size());
      o_errors++;
    end
    if (was_reset && pop_valid) begin
      $error("%s: pop valid in the cycle after a reset", name);
      o_errors++;
    end
    if (KIND != "reg" && pop_valid != valid_expected) begin
      $error("%s: pop valid %0b, expected %0b in cycle %0d", name, pop_valid, valid_expected,
             cycle);
      o_errors++;
    end else if (pop_valid) begin
      if (model.size() != 0) begin
        if (pop_data !== model[0].data) begin
          $error("%s: pop data %h, expected %h", name, pop_data, model[0].data);
          o_errors++;
        end
      end else if (BYPASS && push_valid) begin
        if (pop_data !== push_data) begin
          $error("%s: bypass data %h, expected %h", name, pop_data, push_data);
          o_errors++;
        end
      end else begin
        $error("%s: pop valid with %h and nothing stored", name, pop_data);
        o_errors++;
      end
    end
  endtask

  // The edge that samples the reset drops every entry and the handshakes
  task automatic update_model();
    was_reset = !pulse_n;
    if (model.size() == DEPTH) begin
      full_cycles++;
    end
    if (model.size() == 0) begin
      empty_cycles++;
    end
    if (!pulse_n) begin
      resets++;
      if (pop_valid && !pop_ready) begin
        held_resets++;
      end
      model.delete();
      return;
    end

    if (pop_fire) begin
      pops++;
      pop_streak++;
      if (pop_streak > longest_streak) begin
        longest_streak = pop_streak;
      end
    end else begin
      pop_streak = 0;
    end
    if (push_fire) begin
      pushes++;
    end
    if (push_fire && pop_fire) begin
      push_pop_same++;
    end

    if (BYPASS && push_fire && pop_fire && model.size() == 0) begin
      bypassed++;
    end else begin
      if (pop_fire && model.size() != 0) begin
        void'(model.pop_front());
        front_from = cycle + 1;
      end
      if (push_fire) begin
        model.push_back('{data: push_data, pushed: cycle});
      end
    end
  endtask

endmodule
