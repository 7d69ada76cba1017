# =============================================================================
# keep_modules.tcl : laypnr hook keeping the units' ports and logic
# =============================================================================

# Buffers, clock trees and rebuilt logic stay on one side of each unit port,
# so that the equivalence check can take the routed netlist unit by unit.
# The setting is stored in the design and must be made before the first step
# that edits the netlist.
set_opt_config -keep_module_ports 1
report_opt_config

# The floorplan step removes logic that no top output reads, which leaves a
# unit output that the top ignores without a driver, and the check of that
# unit then refuses the netlist. The step is skipped for this reason, at the
# cost of the few cells behind such outputs.
rename ::eliminate_dead_logic ::eliminate_dead_logic_skipped
proc ::eliminate_dead_logic {args} {
  puts "eliminate_dead_logic skipped: unit outputs keep their drivers"
}

# Unit outputs that the top does not read keep their drivers
source [file join [file dirname [file normalize [info script]]] .. syn unit_outputs.tcl]
