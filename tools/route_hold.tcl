# =============================================================================
# route_hold.tcl : laypnr hold repair on the detailed routes
# =============================================================================

# Runs as the flow's POST_DETAIL_ROUTE_TCL. Detailed routing lengthens some
# clock wires, so a capture clock at BC can arrive later than global routing
# estimated, and paths repaired up to global routing miss hold again.
# repair_routed_timing times the extracted wires, pads the ends that miss and
# routes only the changed nets again with the flow's own router options.
set route_hold_margin 5

set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X

repair_routed_timing \
  -hold_margin $route_hold_margin \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args
