# ============================================================================
# figures.tcl : routed nets, router errors and slack per corner
# ============================================================================

set block [ord::get_db_block]
set chan  [open $::env(REPORTS_DIR)/pnr_figures.txt w]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set cells        0
set macros       0
set hold_buffers 0
set area         0.0
set dbu          [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} { incr macros }
  if {[regexp {^hold[0-9]+$} [$inst getName]]} { incr hold_buffers }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
puts $chan [format "%-18s %d"   pnr_cells    $cells]
puts $chan [format "%-18s %d"   pnr_macros   $macros]
puts $chan [format "%-18s %d"   hold_buffers $hold_buffers]
puts $chan [format "%-18s %.1f" pnr_area_um2 $area]
puts $chan [format "%-18s %.1f" die_um \
  [expr {double([$die dx]) / $dbu}]]
puts $chan [format "%-18s %.1f" die_height_um \
  [expr {double([$die dy]) / $dbu}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins must carry routed wire.
set routed   0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $chan [format "%-18s %d" nets_routed   $routed]
puts $chan [format "%-18s %d" nets_unrouted $unrouted]

# Router errors left after the last pass of the detailed router
set drc 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set drc_chan [open $drc_file r]
  foreach line [split [read $drc_chan] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} { incr drc }
  }
  close $drc_chan
} else {
  set drc -1
}
puts $chan [format "%-18s %d" route_drc $drc]

# ----------------------------------------------------------------------------
# Slack
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $chan [format "%-18s %.1f" setup_wns_ps_$corner \
    [worst_slack -max -corner $corner]]
  puts $chan [format "%-18s %.1f" setup_tns_ps_$corner \
    [total_negative_slack -max -corner $corner]]
  puts $chan [format "%-18s %.1f" hold_wns_ps_$corner \
    [worst_slack -min -corner $corner]]
  puts $chan [format "%-18s %.1f" hold_tns_ps_$corner \
    [total_negative_slack -min -corner $corner]]
}
close $chan

report_checks -path_delay max -group_path_count 5 \
  > $::env(REPORTS_DIR)/pnr_setup_paths.rpt
report_checks -path_delay min -group_path_count 5 \
  > $::env(REPORTS_DIR)/pnr_hold_paths.rpt

# Port paths with the clocks expanded, so the source latency that the port
# clock takes from the tree shows beside the tree's own arrival
report_checks -path_delay max -from [all_inputs -no_clocks] -format full_clock_expanded \
  > $::env(REPORTS_DIR)/pnr_port_paths.rpt
report_checks -path_delay min -to [all_outputs] -format full_clock_expanded \
  >> $::env(REPORTS_DIR)/pnr_port_paths.rpt
