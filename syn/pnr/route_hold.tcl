# ============================================================================
# route_hold.tcl : hold repair on the extracted wires of the route
# ============================================================================

# Hold is checked again on the extracted wires of the route and repaired
# there, with the touched nets routed again, because the global router
# detours port nets around the crowded pin edges that the detailed router
# crosses straight. A port path can then meet hold on the global routes and
# miss it once routed.
set hold_rounds 3
set hold_spef   $::env(OBJECTS_DIR)/5_2_route_hold.spef
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]

define_process_corner -ext_model_index 0 X

for {set round 1} {$round <= $hold_rounds} {incr round} {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $hold_spef
  read_spef $hold_spef

  set hold_worst [worst_slack -min]
  puts [format "Hold after route, round %d: worst slack %.2f" $round $hold_worst]
  if {$hold_worst >= 0} {
    break
  }

  # Repair and route the touched nets again
  global_route -start_incremental
  repair_timing -hold -hold_margin $hold_margin -verbose
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
}

file delete $hold_spef
