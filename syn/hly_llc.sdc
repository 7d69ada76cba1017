# =============================================================================
# hly_llc.sdc : clock and port budgets of the cache at 450 MHz
# =============================================================================

# Times in ps, the unit of the standard cell libraries

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set period      2222
set input_max   [expr {0.30 * $period}]
set output_max  [expr {0.30 * $period}]
set port_min    0

create_clock -name clk -period $period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Every port faces a registered interface of the SoC (AXI4, AXI4-Stream, APB
# and the reset synchronizer), so the far side is given 30% of the period for
# its clock-to-output and wiring, leaving 70% inside the cache. The minimum is
# 0 because the far side may launch straight from a flop beside the port.
set data_inputs  [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $port_min   $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $port_min   [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# None: every path is single-cycle, the reset included, because it is
# synchronous and reaches the flops as data.
