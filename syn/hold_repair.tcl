# ============================================================================
# hold_repair.tcl : setup and hold repair on global routes
# ============================================================================

# Setup first, with room for detailed routing, then hold, so that no setup
# buffer lowers the hold slack after it was repaired. Hold repair keeps the
# setup margin. The hold margin is 60 ps because the fast corner's hold slack
# after detailed routing has come out up to 54 ps below this estimate.
estimate_parasitics -global_routing
repair_timing -setup -setup_margin 40 -verbose
repair_timing -hold -hold_margin 60 -setup_margin 20 -verbose

global_route -start_incremental
detailed_placement
global_route -end_incremental

estimate_parasitics -global_routing
report_worst_slack -min
