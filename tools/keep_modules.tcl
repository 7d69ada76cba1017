# =============================================================================
# keep_modules.tcl : laypnr hook keeping the units' ports and drivers
# =============================================================================

# Buffers, clock trees and rebuilt logic stay on one side of each unit port,
# so that the equivalence check can take the routed netlist unit by unit.
# The setting is stored in the design and must be made before the first step
# that edits the netlist.
set_opt_config -keep_module_ports 1
report_opt_config

# The floorplan's removal of dead logic is skipped. It takes the driver of a
# unit output for dead when the reading unit leaves that bit unread, and the
# unit output is then left without a driver, which its proof refuses.
rename ::eliminate_dead_logic ::eliminate_dead_logic_skipped
proc ::eliminate_dead_logic {args} {
  puts "eliminate_dead_logic skipped: unit outputs keep their drivers"
}
