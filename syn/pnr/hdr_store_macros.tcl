# ============================================================================
# hdr_store_macros.tcl : header store register files in columns
# ============================================================================

# Every register file has all its signal pins on its left edge, so each
# partition gets one column of macros with a standard cell channel on its
# left, and no pin edge faces another macro.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_dx [expr {double([$core dx]) / $dbu}]
set core_dy [expr {double([$core dy]) / $dbu}]

# The grid is a multiple of the site and the M5 pitch across and of the row
# and the M4 pitch up. Off this grid the pins miss the tracks, and detailed
# routing left about 8,000 spacing faults at the pin edges.
set grid_x 0.432
set grid_y 2.160

proc snap {value grid} {
  return [expr {floor($value / $grid) * $grid}]
}

# ----------------------------------------------------------------------------
# Macros by partition
# ----------------------------------------------------------------------------
set columns [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_part\\?\[(\d+)\\?\].*g_row\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> part row col]} {
    error "macro $name is not in a header partition"
  }
  dict lappend columns $part [list $row $col $name]
  set macro_w [expr {double([$master getWidth]) / $dbu}]
  set macro_h [expr {double([$master getHeight]) / $dbu}]
}

set parts [lsort -integer [dict keys $columns]]
set count [llength $parts]
set pitch [expr {$core_dx / $count}]

# ----------------------------------------------------------------------------
# Columns
# ----------------------------------------------------------------------------
# A column sits at the right of its pitch. Its macros are spread evenly over
# the core height, tile row by tile row.
foreach part $parts {
  set macros [lsort -index 1 -integer [lsort -index 0 -integer [dict get $columns $part]]]
  set stack  [llength $macros]
  set gap    [expr {($core_dy - $stack * $macro_h) / $stack}]
  if {$gap < 1.0} {
    error "core height [format %.1f $core_dy] um is too small for $stack macros"
  }
  set slot [lsearch -integer $parts $part]
  set x    [snap [expr {$core_x0 + ($slot + 1) * $pitch - $macro_w - 1.0}] $grid_x]
  set index 0
  foreach macro $macros {
    set y [snap [expr {$core_y0 + $gap / 2 + $index * ($macro_h + $gap)}] $grid_y]
    place_macro -macro_name [lindex $macro 2] -location [list $x $y] -orientation R0
    incr index
  }
}
