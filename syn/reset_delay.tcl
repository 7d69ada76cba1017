# =============================================================================
# reset_delay.tcl : reset input budget once placement has buffered it
# =============================================================================

set reset_max [expr {0.30 * [get_property [get_clocks clk] period]}]

set_input_delay -clock clk -max $reset_max [get_ports i_rst_n]
set_input_delay -clock clk -min 0          [get_ports i_rst_n]
