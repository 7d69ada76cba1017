# =============================================================================
# post_route_repair.tcl : laypnr hook repairing hold and slew on routed wires
# =============================================================================

# The last hold repair of the flow runs on global routes with 20 ps in hand,
# and an input path that met it there has missed hold by 2.7 ps once routed
# and extracted, with four nets over the slew limit. The routed design is
# therefore extracted and repaired once more, and the touched nets routed
# again, before the database of the step is written.
define_process_corner -ext_model_index 0 X
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args
