# =============================================================================
# keep_modules.tcl : laypnr hook keeping the units' ports
# =============================================================================

# Buffers, clock trees and rebuilt logic stay on one side of each unit port,
# so that the equivalence check can take the routed netlist unit by unit.
# The setting is stored in the design and must be made before the first step
# that edits the netlist.
set_opt_config -keep_module_ports 1
report_opt_config
