// ============================================================================
// hly_stash_bfm.sv : AXI4-Stream stash source with pacing and faults
// ============================================================================

module hly_stash_bfm
  import hly_stash_pkg::*;
  import hly_model_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic         o_tvalid,
    input  logic         i_tready,
    output logic [511:0] o_tdata,
    output logic [ 63:0] o_tkeep,
    output logic         o_tlast,
    output logic [159:0] o_tuser
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Chance of a bubble before each beat, in percent
  int unsigned    bubble_rate = 0;

  // Paced mode: beats per 1000 cycles, 0 for as fast as TREADY allows
  int unsigned    pace = 0;

  // ==========================================================================
  // State
  // ==========================================================================

  longint         cycle = 0;
  bit             trace = $test$plusargs("TRACE_STASH");

  hly_stash_burst queue                                 [$];
  hly_stash_burst sent                                  [$];
  hly_stash_burst current;
  int             beat = 0;
  int             idle = 0;
  int             credit = 0;

  longint         beats_sent = 0;
  longint         bursts_sent = 0;
  longint         held_cycles = 0;

  // Cycles with a beat to send and TREADY low, counted once the first burst
  // of the count has started
  bit             stall_count_on = 1'b0;
  bit             stall_started = 1'b0;
  longint         stall_cycles = 0;
  longint         stall_first = -1;
  longint         stall_last = -1;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tkeep  = '0;
    o_tlast  = 1'b0;
    o_tuser  = '0;
  end

  function automatic void push(hly_stash_burst burst);
    queue.push_back(burst);
  endfunction

  function automatic int unsigned pending();
    return queue.size() + (current != null);
  endfunction

  function automatic void set_bubbles(int unsigned percent);
    bubble_rate = percent;
  endfunction

  function automatic void set_pace(int unsigned beats_per_1000);
    pace   = beats_per_1000;
    credit = 0;
  endfunction

  function automatic void count_stalls(bit on);
    stall_count_on = on;
    stall_started  = 1'b0;
    stall_cycles   = 0;
    stall_first    = -1;
    stall_last     = -1;
  endfunction

  task automatic wait_idle();
    while (pending() != 0) @(posedge i_clk);
  endtask

  // Drop every queued burst and the one in flight, for a reset of the block
  function automatic void flush();
    foreach (queue[i]) queue[i].done = 1'b1;
    queue.delete();
    if (current != null) current.done = 1'b1;
    current = null;
    beat    = 0;
    idle    = 0;
  endfunction

  // ==========================================================================
  // Beats
  // ==========================================================================

  // A taken beat goes to the model, and the header with the last one
  function automatic void beat_taken();
    if (beat == 0) current.t_first = cycle;
    if (current.model_on) begin
      hly_model_stash_port_beat(int'(PORT), current.data[beat], longint'(current.keep[beat]));
    end
    beats_sent++;
    beat++;
    if (beat == current.data.size()) begin
      current.t_last = cycle;
      if (current.model_on)
        current.index = hly_model_stash_port_end(int'(PORT), current.user(), cycle);
      if (trace) begin
        $display("stash %0d @%0d: %s taken as %0d", PORT, cycle, current.describe(), current.index);
      end
      current.done = 1'b1;
      sent.push_back(current);
      bursts_sent++;
      current = null;
      beat    = 0;
    end
  endfunction

  always @(posedge i_clk) begin
    bit send;
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
      o_tlast  <= 1'b0;
    end else begin
      if (o_tvalid && !i_tready) held_cycles++;
      if (o_tvalid && !i_tready && stall_count_on && stall_started) begin
        stall_cycles++;
        if (stall_first < 0) stall_first = cycle;
        stall_last = cycle;
      end
      if (pace != 0 && credit < 2000) credit += int'(pace);
      if (!(o_tvalid && !i_tready)) begin
        if (o_tvalid) begin
          if (pace != 0) credit -= 1000;
          beat_taken();
        end
        if (current == null && queue.size() != 0) begin
          current = queue.pop_front();
          beat    = 0;
          idle    = current.idle_before;
        end
        send = current != null;
        if (send && idle > 0) begin
          idle--;
          send = 1'b0;
        end
        if (send && bubble_rate != 0 && ($urandom % 100) < bubble_rate) send = 1'b0;
        if (send && pace != 0 && credit < 1000) send = 1'b0;
        if (send && stall_count_on) stall_started = 1'b1;
        o_tvalid <= send;
        if (send) begin
          o_tdata <= current.data[beat];
          o_tkeep <= current.keep[beat];
          o_tlast <= (beat == current.data.size() - 1);
          o_tuser <= (beat == 0) ? current.user() : '0;
        end else begin
          o_tlast <= 1'b0;
        end
      end
    end
  end

  function automatic void report();
    $display("stash bfm %0d: %0d bursts, %0d beats sent, TREADY low for %0d cycles with a beat",
             PORT, bursts_sent, beats_sent, held_cycles);
  endfunction

  // ==========================================================================
  // Checks on the port
  // ==========================================================================

  a_tready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_tready))
  else $error("stash_bfm %0d: X on TREADY", PORT);

endmodule
