#!/usr/bin/env bash
# ============================================================================
# synth_run.sh : synthesis of one slice with timing summary
# ============================================================================
# usage: synth_run.sh FILELIST TOP SDC OUTDIR
# SYNTH_PARAMS may hold NAME=VALUE overrides of the top's parameters, and
# SYNTH_BLACKBOXES modules to leave as empty boxes. SYNTH_AIM_PS is a period
# in ps to build for in place of the SDC's, and SYNTH_MAX_FANOUT a fan-out
# limit up to which the netlist is buffered. The reports time at the SDC.
set -euo pipefail

filelist=$(realpath "$1")
top=$2
sdc=$(realpath "$3")
out=$4

: "${SYNTH_LIBS:?}"
: "${SYNTH_MACRO_LIBS:=}"
: "${SYNTH_LEFS:=}"
: "${SYNTH_DONT_USE:=}"
: "${SYNTH_DEFINES:=}"
: "${SYNTH_THREADS:=4}"
: "${SYNTH_EFFORT:=medium}"
: "${SYNTH_PATHS:=20}"
: "${SYNTH_PARAMS:=}"
: "${SYNTH_BLACKBOXES:=}"
: "${SYNTH_AIM_PS:=}"
: "${SYNTH_MAX_FANOUT:=}"

mkdir -p "$out"
out=$(realpath "$out")
rm -f "$out/summary.txt" "$out/netlist.v"

# ----------------------------------------------------------------------------
# Aim and buffering
# ----------------------------------------------------------------------------
# The timing report counts wires by fan-out alone, before placement repairs
# them. Trees that synthesis would leave to the placer are therefore built
# into the netlist, and the aim makes room for the rest of that difference.
buffering=""
if [[ -n $SYNTH_MAX_FANOUT ]]; then
  buffering="set_layout_estimate -figures {hand_over 0 pin_trees 4}
set_max_fanout $SYNTH_MAX_FANOUT [current_design]"
fi
aim=""
if [[ -n $SYNTH_AIM_PS ]]; then
  aim="-period $SYNTH_AIM_PS"
fi

# ----------------------------------------------------------------------------
# Script
# ----------------------------------------------------------------------------
cat > "$out/synth.tcl" <<EOF
set top      $top
set out      $out
set filelist $filelist

set threads  $SYNTH_THREADS
set dont_use {$SYNTH_DONT_USE}
set libs     {$SYNTH_LIBS $SYNTH_MACRO_LIBS}
set lefs     {$SYNTH_LEFS}
set defines  {$SYNTH_DEFINES}
set params   {$SYNTH_PARAMS}
set blackboxes {$SYNTH_BLACKBOXES}
set unit_counts 1
source $(dirname "$(realpath "$0")")/read_design.tcl

read_sdc $sdc
$buffering

synthesize -effort $SYNTH_EFFORT $aim
write_netlist \$out/netlist.v

# Reports
report_results
report_memories
report_cell_usage -flat > \$out/cells.rpt
report_checks -path_count $SYNTH_PATHS > \$out/paths.rpt
report_checks -path_count 100000 -slack_max 0 -format end > \$out/failing.rpt

report_estimate -path_count 4 > \$out/estimate.rpt

set area 0.0
set macros 0
set cells [get_cells *]
# An empty box has no area
foreach cell \$cells {
  set cell_area [get_property \$cell area]
  if {\$cell_area ne ""} { set area [expr {\$area + \$cell_area}] }
  if {[string is true -strict [get_property \$cell is_macro]]} { incr macros }
}

set chan [open \$out/figures.txt w]
puts \$chan [format "%-16s %s"   slice        \$top]
puts \$chan [format "%-16s %d"   cells        [llength \$cells]]
puts \$chan [format "%-16s %d"   macros       \$macros]
puts \$chan [format "%-16s %.1f" area_um2     \$area]
puts \$chan [format "%-16s %.1f" sta_wns_ps   [worst_slack -max]]
puts \$chan [format "%-16s %.1f" sta_tns_ps   [total_negative_slack -max]]
close \$chan
EOF

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
(cd "$out" && gatesyn synth.tcl) > "$out/synth.log" 2>&1 || {
  echo "synthesis of $top stopped, see $out/synth.log" >&2
  grep -E "ERROR|Error" "$out/synth.log" | head -n 20 >&2 || true
  exit 1
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# The result note gives the slack by the layout estimate; the timing report
# gives it with ideal clocks and unbuffered wires. Both must be met. Under an
# aim the note times at the aim, so its slack is the harder of the two.
grep -E "FLOW-04[0-6]" "$out/synth.log" > "$out/flow_notes.txt" || true
result=$(grep -F "[FLOW-040]" "$out/synth.log" | tail -n 1 || true)
if [[ $result =~ met\ with\ ([0-9.]+)\ ps ]]; then
  estimate_slack=${BASH_REMATCH[1]}
elif [[ $result =~ (missed|short)[^0-9]*([0-9.]+)\ ps ]]; then
  estimate_slack=-${BASH_REMATCH[2]}
else
  estimate_slack=unknown
fi
sta_slack=$(awk '$1 == "sta_wns_ps" {print $2}' "$out/figures.txt")
failing=$(grep -c "^Endpoint" "$out/failing.rpt" || true)

verdict=PASS
if [[ $estimate_slack == unknown ]] \
   || awk -v a="$estimate_slack" -v b="$sta_slack" 'BEGIN {exit !(a < 0 || b < 0)}'; then
  verdict=FAIL
fi

# Cells of every unit, two levels below the slice. The count read from the
# netlist must match the count of synthesis, or a line went unparsed.
"$(dirname "$(realpath "$0")")/unit_cells.py" "$out/netlist.v" "$top" 2 > "$out/units.txt" || true
netlist_cells=$(awk -v top="$top" '$1 == top {print $3; exit}' "$out/units.txt")
if [[ $netlist_cells != "$(awk '$1 == "cells" {print $2}' "$out/figures.txt")" ]]; then
  echo "unit count of $top does not match its netlist" >&2
  verdict=FAIL
fi

{
  cat "$out/figures.txt"
  printf '%-16s %s\n' failing_ends "$failing"
  printf '%-16s %s\n' est_slack_ps "$estimate_slack"
  printf '%-16s %s\n' timing "$verdict"
  cat "$out/units.txt"
} > "$out/summary.txt"

cat "$out/summary.txt"
[[ $verdict == PASS ]]
