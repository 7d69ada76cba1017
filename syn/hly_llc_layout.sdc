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

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# The reset fans out to every control flop and stays unbuffered until the
# placer's repair step, so it is left out here and given its delays after
# placement by syn/reset_delay.tcl.
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
