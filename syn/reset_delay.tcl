# =============================================================================
# reset_delay.tcl : reset input budget once placement has buffered it
# =============================================================================

# The same budget as the data inputs, against the SoC's virtual clock of
# syn/hly_llc_layout.sdc
set reset_max [expr {0.30 * [get_property [get_clocks soc_clk] period]}]

set_input_delay -clock soc_clk -max $reset_max [get_ports i_rst_n]
set_input_delay -clock soc_clk -min 0          [get_ports i_rst_n]
