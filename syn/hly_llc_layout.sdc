# =============================================================================
# hly_llc_layout.sdc : clock and data port budgets for layout
# =============================================================================

# Times in ps, the unit of the standard cell libraries

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set period      2222
set input_max   [expr {0.30 * $period}]
set input_min   0
set output_max  [expr {0.30 * $period}]
set output_min  0

create_clock -name clk -period $period [get_ports i_clk]

# The far side of every port is a flop of the SoC beside the port, clocked by
# a tree that is balanced with the block's own at their common root. Until the
# tree is built, a virtual clock without latency stands for it, so the budgets
# are measured from the edge at the block's flops. From clock tree synthesis
# on, syn/port_reference.tcl times the same budgets from the built tree.
create_clock -name soc_clk -period $period

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The far side takes 30% of the period and 70% is left inside the cache. The
# minimum is 0 because the far side may launch straight from a flop beside the
# port.
#
# The reset fans out to every control flop and stays unbuffered until the
# placer's repair step, so it is left out here and given its budget with the
# others at clock tree synthesis.
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

set_input_delay  -clock soc_clk -max $input_max  $data_inputs
set_input_delay  -clock soc_clk -min $input_min  $data_inputs
set_output_delay -clock soc_clk -max $output_max [all_outputs]
set_output_delay -clock soc_clk -min $output_min [all_outputs]
