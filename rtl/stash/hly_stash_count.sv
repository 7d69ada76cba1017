// ============================================================================
// hly_stash_count.sv : per-channel burst class counters
// ============================================================================

module hly_stash_count
  import hly_pkg::*;
  import hly_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // One classified burst
    input logic                         i_valid,
    input logic       [PORT_CHAN_W-1:0] i_channel,
    input hly_class_e                   i_class,

    // Counter snapshot
    input  logic                                               i_snapshot,
    output logic [PORT_CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] o_ch_class
);

  logic                                                     valid_r;
  logic       [  PORT_CHAN_W-1:0]                           channel_r;
  hly_class_e                                               class_r;
  logic       [PORT_CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] count_r;
  logic       [PORT_CHANNELS-1:0][CLASSES-1:0][COUNT_W-1:0] snap_r;

  // ==========================================================================
  // Input register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    channel_r <= i_channel;
    class_r   <= i_class;
  end

  // ==========================================================================
  // Counters and snapshot
  // ==========================================================================

  // Each counter has its own incrementer, so no wide select sits before the add
  for (genvar chan = 0; chan < PORT_CHANNELS; chan++) begin : g_chan
    for (genvar cls = 0; cls < CLASSES; cls++) begin : g_class
      logic bump;

      assign bump = valid_r && (channel_r == PORT_CHAN_W'(chan)) && (class_r == hly_class_e'(cls));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r[chan][cls] <= '0;
          snap_r[chan][cls]  <= '0;
        end else begin
          if (bump) begin
            count_r[chan][cls] <= count_r[chan][cls] + COUNT_W'(1);
          end
          if (i_snapshot) begin
            snap_r[chan][cls] <= count_r[chan][cls];
          end
        end
      end
    end
  end

  assign o_ch_class = snap_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_class_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> int'(i_class) < CLASSES);

  a_snapshot_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snapshot ##1 $past(i_rst_n) |-> snap_r == $past(count_r));
`endif

endmodule
