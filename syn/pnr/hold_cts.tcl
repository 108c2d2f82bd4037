# ============================================================================
# hold_cts.tcl : finish hold repair after clock tree synthesis
# ============================================================================

# Output hold at BC is timed against a port clock that takes its latency from
# the WC tree, so a unit with wide registered outputs needs more hold buffers
# than the default limit of the repair. Units whose hold is already met get
# none here.
set hold_margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

estimate_parasitics -placement
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
