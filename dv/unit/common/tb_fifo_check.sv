// ============================================================================
// tb_fifo_check.sv : one FIFO against a queue model
// ============================================================================

module tb_fifo_check #(
    parameter int unsigned DEPTH  = 2,
    parameter bit          BYPASS = 1'b0,
    parameter int unsigned CYCLES = 20000
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done,
    output int   o_errors
);

  typedef logic [15:0] data_t;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic                    push_valid;
  data_t                   push_data;
  logic                    push_ready;
  logic                    pop_valid;
  data_t                   pop_data;
  logic                    pop_ready;
  logic        [CNT_W-1:0] count;

  data_t                   model      [$];
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             bypassed;
  int unsigned             push_pct;
  int unsigned             pop_pct;
  logic                    push_fire;
  logic                    pop_fire;

  hly_fifo #(
      .T     (data_t),
      .DEPTH (DEPTH),
      .BYPASS(BYPASS)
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

  // Stimulus holds a push until it is taken
  initial begin
    o_done     = 1'b0;
    o_errors   = 0;
    push_valid = 1'b0;
    push_data  = '0;
    pop_ready  = 1'b0;
    pushes     = 0;
    pops       = 0;
    bypassed   = 0;
    @(posedge i_clk iff i_rst_n);
    #1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Rate phases: drain, fill, balanced
      if (cycle % 500 == 0) begin
        push_pct = $urandom_range(10, 100);
        pop_pct  = $urandom_range(10, 100);
      end
      if (!push_valid || push_ready) begin
        push_valid = ($urandom_range(99) < push_pct);
        push_data  = data_t'($urandom);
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
    repeat (DEPTH + 2) begin
      #1;
      check_outputs();
      @(posedge i_clk);
      update_model();
      #1;
    end
    if (model.size() != 0) begin
      $error("fifo D%0d B%0d: %0d entries left after drain", DEPTH, BYPASS, model.size());
      o_errors++;
    end
    if (pushes < CYCLES / 8 || (BYPASS && bypassed == 0)) begin
      $error("fifo D%0d B%0d: too little traffic (%0d pushes, %0d bypassed)", DEPTH, BYPASS,
             pushes, bypassed);
      o_errors++;
    end
    $display("fifo D%0d B%0d: %0d pushes, %0d pops, %0d bypassed", DEPTH, BYPASS, pushes, pops,
             bypassed);
    o_done = 1'b1;
  end

  // Outputs against the model before the edge
  task automatic check_outputs();
    logic expect_valid;
    push_fire = push_valid && push_ready;
    pop_fire = pop_valid && pop_ready;
    expect_valid = (model.size() != 0) || (BYPASS && push_valid);
    if (int'(count) != model.size()) begin
      $error("fifo D%0d B%0d: count %0d, model %0d", DEPTH, BYPASS, count, model.size());
      o_errors++;
    end
    if (push_ready != (model.size() < DEPTH)) begin
      $error("fifo D%0d B%0d: push ready %0b with %0d stored", DEPTH, BYPASS, push_ready,
             model.size());
      o_errors++;
    end
    if (pop_valid != expect_valid) begin
      $error("fifo D%0d B%0d: pop valid %0b, expected %0b", DEPTH, BYPASS, pop_valid, expect_valid);
      o_errors++;
    end else if (pop_valid) begin
      if (model.size() != 0 && pop_data !== model[0]) begin
        $error("fifo D%0d B%0d: pop data %h, expected %h", DEPTH, BYPASS, pop_data, model[0]);
        o_errors++;
      end
      if (model.size() == 0 && pop_data !== push_data) begin
        $error("fifo D%0d B%0d: bypass data %h, expected %h", DEPTH, BYPASS, pop_data, push_data);
        o_errors++;
      end
    end
  endtask

  task automatic update_model();
    if (push_fire) begin
      pushes++;
    end
    if (pop_fire) begin
      pops++;
    end
    if (push_fire && pop_fire && model.size() == 0) begin
      bypassed++;
    end else begin
      if (pop_fire) begin
        void'(model.pop_front());
      end
      if (push_fire) begin
        model.push_back(push_data);
      end
    end
  endtask

endmodule
