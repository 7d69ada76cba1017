// ============================================================================
// tb_fifo_rf_check.sv : one register-file FIFO against a queue model
// ============================================================================

module tb_fifo_rf_check #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  typedef logic [WIDTH-1:0] data_t;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef struct {
    data_t data;
    int    pushed;
  } entry_t;

  logic                    push_valid;
  data_t                   push_data;
  logic                    push_ready;
  logic                    pop_valid;
  data_t                   pop_data;
  logic                    pop_ready;
  logic        [CNT_W-1:0] count;

  entry_t                  model          [$];
  int                      cycle;
  int                      front_from;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             full_cycles;
  int unsigned             empty_cycles;
  int unsigned             pop_streak;
  int unsigned             longest_streak;
  int unsigned             push_pop_same;
  int unsigned             push_pct;
  int unsigned             pop_pct;
  logic                    push_fire;
  logic                    pop_fire;

  hly_fifo_rf #(
      .T    (data_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .i_push_data (push_data),
      .o_push_ready(push_ready),
      .o_pop_valid (pop_valid),
      .o_pop_data  (pop_data),
      .i_pop_ready (pop_ready),
      .o_count     (count)
  );

  function automatic data_t random_word();
    data_t word;
    for (int unsigned part = 0; part < WIDTH; part += 32) begin
      word = (word << 32) | data_t'($urandom);
    end
    return word;
  endfunction

  // Stimulus holds a push until it is taken
  initial begin
    o_done         = 1'b0;
    o_errors       = 0;
    push_valid     = 1'b0;
    push_data      = '0;
    pop_ready      = 1'b0;
    pushes         = 0;
    pops           = 0;
    full_cycles    = 0;
    empty_cycles   = 0;
    pop_streak     = 0;
    longest_streak = 0;
    push_pop_same  = 0;
    front_from     = 0;
    @(posedge i_clk iff i_rst_n);
    #1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // Rate phases: drain, fill, balanced, full rate both sides
      if (cycle % 500 == 0) begin
        if (cycle % 2000 == 1500) begin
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
      pop_ready = ($urandom_range(99) < pop_pct);
      #1;
      check_outputs();
      @(posedge i_clk);
      update_model();
      #1;
    end
    push_valid = 1'b0;
    pop_ready  = 1'b1;
    repeat (DEPTH + 4) begin
      #1;
      check_outputs();
      @(posedge i_clk);
      update_model();
      cycle++;
      #1;
    end
    if (model.size() != 0) begin
      $error("fifo_rf %0dx%0d: %0d entries left after drain", DEPTH, WIDTH, model.size());
      o_errors++;
    end
    // Two entries cover the two-cycle turn, so only deeper queues run at full rate
    if (pushes < CYCLES / 8 || full_cycles == 0 || empty_cycles == 0 || push_pop_same == 0 ||
        (DEPTH >= 3 && longest_streak < 4 * DEPTH)) begin
      $error(
          "fifo_rf %0dx%0d: too little traffic (%0d pushes, %0d full, %0d empty, %0d push with pop, streak %0d)",
          DEPTH, WIDTH, pushes, full_cycles, empty_cycles, push_pop_same, longest_streak);
      o_errors++;
    end
    $display(
        "fifo_rf %0dx%0d: %0d pushes, %0d pops, %0d cycles full, %0d empty, longest pop run %0d",
        DEPTH, WIDTH, pushes, pops, full_cycles, empty_cycles, longest_streak);
    if (u_dut.u_rf.USE_MACRO) begin
      $display("fifo_rf %0dx%0d: %0d by %0d macro tiles", DEPTH, WIDTH, u_dut.u_rf.ROWS,
               u_dut.u_rf.COLS);
    end
    o_done = 1'b1;
  end

  // An entry pushed in cycle t can be at the head in cycle t+2, and the next
  // entry follows the cycle after a pop, so a full queue drains at one a cycle
  task automatic check_outputs();
    logic expect_valid;
    push_fire = push_valid && push_ready;
    pop_fire = pop_valid && pop_ready;
    expect_valid = (model.size() != 0) && (cycle >= model[0].pushed + 2) && (cycle >= front_from);
    if (int'(count) != model.size()) begin
      $error("fifo_rf %0dx%0d: count %0d, model %0d", DEPTH, WIDTH, count, model.size());
      o_errors++;
    end
    if (push_ready != (model.size() < DEPTH)) begin
      $error("fifo_rf %0dx%0d: push ready %0b with %0d stored", DEPTH, WIDTH, push_ready,
             model.size());
      o_errors++;
    end
    if (pop_valid != expect_valid) begin
      $error("fifo_rf %0dx%0d: pop valid %0b, expected %0b in cycle %0d", DEPTH, WIDTH, pop_valid,
             expect_valid, cycle);
      o_errors++;
    end else if (pop_valid && pop_data !== model[0].data) begin
      $error("fifo_rf %0dx%0d: pop data %h, expected %h", DEPTH, WIDTH, pop_data, model[0].data);
      o_errors++;
    end
  endtask

  task automatic update_model();
    if (model.size() == DEPTH) begin
      full_cycles++;
    end
    if (model.size() == 0) begin
      empty_cycles++;
    end
    if (pop_fire) begin
      void'(model.pop_front());
      front_from = cycle + 1;
      pops++;
      pop_streak++;
      if (pop_streak > longest_streak) begin
        longest_streak = pop_streak;
      end
    end else begin
      pop_streak = 0;
    end
    if (push_fire) begin
      model.push_back('{data: push_data, pushed: cycle});
      pushes++;
      if (pop_fire) begin
        push_pop_same++;
      end
    end
  endtask

endmodule
