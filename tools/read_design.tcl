# ============================================================================
# read_design.tcl : file list and design reader of the synthesis scripts
# ============================================================================
# -F and -f nest relative to the list, +incdir+ adds a folder

set sources  {}
set includes {}

proc read_list {path} {
  global sources includes
  set base [file dirname $path]
  set chan [open $path r]
  set words {}
  foreach line [split [read $chan] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  close $chan
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F" || $word eq "-f"} {
      incr i
      read_list [file join $base [lindex $words $i]]
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes [file join $base $dir] }
      }
    } else {
      lappend sources [file join $base $word]
    }
  }
}

# ----------------------------------------------------------------------------
# Libraries and RTL of one top, linked
# ----------------------------------------------------------------------------
# Needs top, filelist, threads, dont_use, libs, lefs, defines and params;
# blackboxes, where set, names modules to keep as empty boxes
read_list $filelist
set_thread_count $threads

# Standard cells first for their units, macros last
read_liberty -dont_use $dont_use $libs
foreach lef $lefs {
  if {[string match "*tech*" $lef]} { read_lef -tech $lef } else { read_lef -library $lef }
}

set rtl_options [list -top $top]
foreach dir $includes { lappend rtl_options -include $dir }
foreach define $defines { lappend rtl_options -define $define }
foreach param $params { lappend rtl_options -parameter $param }
if {[info exists blackboxes]} {
  foreach box $blackboxes { lappend rtl_options -blackbox $box }
}
read_rtl {*}$rtl_options $sources
set_design_rules -same_polarity

# Cells are grouped into their modules after optimisation across the
# borders, so the count per unit costs no timing
if {[info exists unit_counts] && $unit_counts} {
  set_keep_hierarchy -all -across
}
link_design $top
