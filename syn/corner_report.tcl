# =============================================================================
# corner_report.tcl : slack and port paths by corner, routing state
# =============================================================================

set report_path $::env(REPORTS_DIR)/6_corners.rpt

# -----------------------------------------------------------------------------
# Input budgets
# -----------------------------------------------------------------------------

# Hold repair timed the inputs 30 ps harder than their budget
# (port_reference.tcl). The figures here time them against the budget itself,
# a minimum delay of 0 from the same reference flop. The constraints hold one
# line for each input bit, and every one must be found.
set port_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set input_min   0
set sdc         [open $::env(RESULTS_DIR)/6_1_fill.sdc]
set inputs      0
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^set_input_delay -?[0-9.]+ (.* -min .*)$} $line -> rest]} {
    eval set_input_delay $input_min [string map {" -add_delay" ""} $rest]
    incr inputs
  }
}
close $sdc
if {$inputs != [llength $port_inputs]} {
  error "6_1_fill.sdc gives $inputs minimum input delays for [llength $port_inputs] inputs"
}

set report [open $report_path w]

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------

# Values in ps, the unit of the cell libraries
foreach corner $::env(CORNERS) {
  puts $report [format "slack %-3s %-5s ws %10.1f tns %12.1f" $corner setup \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner]]
  puts $report [format "slack %-3s %-5s ws %10.1f tns %12.1f" $corner hold \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# Each net without wires is named in the log
puts $report "every net routed [expr {[design_is_routed -verbose] ? {yes} : {no}}]"
close $report

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------

# The port paths show the far side's clock at each corner, which must be the
# propagated arrival at the port's reference flop
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    foreach {name ends} [list design {} input [list -from $port_inputs] \
                              output [list -to [all_outputs]]] {
      set channel [open $report_path a]
      puts $channel "path $corner $kind $name"
      close $channel
      report_checks -path_delay $delay -corner $corner {*}$ends -format full \
        -digits 1 >> $report_path
    }
  }
}
