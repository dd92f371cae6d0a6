# ============================================================================
# hold_repair.tcl : hold and setup repair on global routes
# ============================================================================

# Repair hold again on the global routes, then legalize and reroute what
# moved. The margin is 100 ps because the fast corner's hold slack after
# detailed routing came out up to 54 ps below this estimate.
estimate_parasitics -global_routing
repair_timing -hold -hold_margin 100 -verbose

# setup that the hold buffers took, with room for detailed routing
repair_timing -setup -setup_margin 40 -verbose

global_route -start_incremental
detailed_placement
global_route -end_incremental

estimate_parasitics -global_routing
report_worst_slack -min
