# ============================================================================
# hold_route.tcl : finish hold repair against the global route
# ============================================================================

# As after clock tree synthesis, the repair gets a higher buffer limit. The
# moved cells are routed again and the guides rewritten, because the guides
# of the stock step are written before this hook.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

estimate_parasitics -global_routing
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 50 -verbose

global_route -start_incremental
detailed_placement
global_route -end_incremental

estimate_parasitics -global_routing
write_guides $::env(RESULTS_DIR)/route.guide
