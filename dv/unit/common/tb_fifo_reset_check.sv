// ============================================================================
// tb_fifo_reset_check.sv : one FIFO through one-cycle resets under traffic
// ============================================================================

module tb_fifo_reset_check #(
    parameter string       KIND   = "fifo",
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned PERIOD = 40,
    parameter int unsigned CYCLES = 8000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  typedef logic [15:0] data_t;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // Pops stop this many cycles before each reset, so that the reset meets a
  // full FIFO whose head is held
  localparam int unsigned HOLD_CYCLES = DEPTH + 4;

  logic                    pulse_n;
  logic                    fifo_rst_n;
  logic                    push_valid;
  data_t                   push_data;
  logic                    push_ready;
  logic                    pop_valid;
  data_t                   pop_data;
  logic                    pop_ready;
  logic        [CNT_W-1:0] count;

  data_t                   model      [$];
  logic                    push_fire;
  logic                    pop_fire;
  logic                    was_reset;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             resets;
  int unsigned             held_resets;

  assign fifo_rst_n = i_rst_n && pulse_n;

  // ==========================================================================
  // FIFO under test
  // ==========================================================================

  if (KIND == "fifo") begin : g_fifo
    hly_fifo #(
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
  end else begin : g_rf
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
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // The reset is driven at the clock edge, as the top-level testbench drives
  // it, so that it is released before the assertions of that edge run
  initial begin
    o_done      = 1'b0;
    o_errors    = 0;
    pulse_n     = 1'b1;
    push_valid  = 1'b0;
    push_data   = '0;
    pop_ready   = 1'b0;
    was_reset   = 1'b0;
    pushes      = 0;
    pops        = 0;
    resets      = 0;
    held_resets = 0;
    @(posedge i_clk iff i_rst_n);
    #1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!push_valid || push_ready) begin
        push_valid = ($urandom_range(99) < 60);
        push_data  = data_t'($urandom);
      end
      pop_ready = (cycle % PERIOD < PERIOD - HOLD_CYCLES) && ($urandom_range(99) < 60);
      #1;
      check_outputs();
      @(posedge i_clk);
      update_model();
      pulse_n <= (cycle % PERIOD != PERIOD - 2);
      #1;
    end
    if (resets < CYCLES / PERIOD - 1 || held_resets < resets / 2 || pops < CYCLES / 8) begin
      $error("%s reset: too little traffic (%0d resets, %0d with a held head, %0d pops)", KIND,
             resets, held_resets, pops);
      o_errors++;
    end
    $display("%s reset: %0d pushes, %0d pops, %0d resets, %0d with a held head", KIND, pushes,
             pops, resets, held_resets);
    o_done = 1'b1;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Pops against the pushes since the last reset
  task automatic check_outputs();
    push_fire = push_valid && push_ready;
    pop_fire  = pop_valid && pop_ready;
    if (int'(count) != model.size()) begin
      $error("%s reset: count %0d, model %0d", KIND, count, model.size());
      o_errors++;
    end
    if (was_reset && pop_valid) begin
      $error("%s reset: pop valid in the cycle after a reset", KIND);
      o_errors++;
    end
    if (pop_fire) begin
      if (model.size() == 0) begin
        $error("%s reset: pop of %h with nothing pushed since the reset", KIND, pop_data);
        o_errors++;
      end else if (pop_data !== model[0]) begin
        $error("%s reset: pop data %h, expected %h", KIND, pop_data, model[0]);
        o_errors++;
      end
    end
  endtask

  // The edge that samples the reset drops every entry and the handshakes
  task automatic update_model();
    was_reset = !pulse_n;
    if (!pulse_n) begin
      resets++;
      if (pop_valid && !pop_ready) begin
        held_resets++;
      end
      model.delete();
      return;
    end
    if (pop_fire) begin
      if (model.size() != 0) begin
        void'(model.pop_front());
      end
      pops++;
    end
    if (push_fire) begin
      model.push_back(push_data);
      pushes++;
    end
  endtask

endmodule
