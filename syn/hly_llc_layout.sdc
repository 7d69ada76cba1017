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

# Insertion delay of the block's clock tree, from the clock input to the
# flops. The layout build's tree is 11 buffers deep and reaches the flops at
# about 740 to 830 ps at the slow corner once timing and hold are repaired
# (make pnr, clock tree and global route steps). The SoC's tree reaches the
# flops beside the ports with the same delay, because the two trees are
# balanced at their common root.
set tree_latency 780

create_clock -name clk -period $period [get_ports i_clk]

# Until the tree is built the flops' clock is ideal, so it is given the
# tree's delay as an estimate; from the clock tree on the propagated clock
# replaces it
set_clock_latency $tree_latency [get_clocks clk]

# The far side of every port is clocked by the SoC's tree, which a virtual
# clock stands for. Its source latency is kept after the clock tree is built,
# so the port budgets below stay measured from the far flop's clock edge.
create_clock -name soc_clk -period $period
set_clock_latency -source $tree_latency [get_clocks soc_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The same budgets as the synthesis constraints: the far side takes 30% of
# the period, 70% is left inside the cache, and the minimum is 0 because the
# far side may launch straight from a flop beside the port.
#
# The reset fans out to every control flop and stays unbuffered until the
# placer's repair step, so it is left out here and given its delays after
# placement by syn/reset_delay.tcl.
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

set_input_delay  -clock soc_clk -max $input_max  $data_inputs
set_input_delay  -clock soc_clk -min $input_min  $data_inputs
set_output_delay -clock soc_clk -max $output_max [all_outputs]
set_output_delay -clock soc_clk -min $output_min [all_outputs]
