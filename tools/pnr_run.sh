#!/usr/bin/env bash
# ============================================================================
# pnr_run.sh : synthesis and layout of one unit
# ============================================================================
# usage: pnr_run.sh FILELIST TOP CONFIG OUTDIR
# PNR_PARAMS may hold NAME=VALUE overrides of the top's parameters, for a
# unit laid out at a reduced size.
set -euo pipefail

filelist=$(realpath "$1")
top=$2
config=$(realpath "$3")
out=$4

: "${SYNTH_LIBS:?}"
: "${SYNTH_MACRO_LIBS:=}"
: "${SYNTH_LEFS:=}"
: "${SYNTH_DONT_USE:=}"
: "${SYNTH_DEFINES:=}"
: "${PNR_CORES:=3}"
: "${FLOW_HOME:?}"
: "${PNR_ROUTER:=$(command -v laypnr)}"
: "${PNR_CELL_LIMIT:=40000}"
: "${PNR_PARAMS:=}"

mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/eq" "$out/flow" "$out/summary.txt"
mkdir -p "$out/eq/in"
start=$(date +%s)

# ----------------------------------------------------------------------------
# Synthesis script
# ----------------------------------------------------------------------------
cat > "$out/synth.tcl" <<EOF
set top      $top
set out      $out
set filelist $filelist

set threads  $PNR_CORES
set dont_use {$SYNTH_DONT_USE}
set libs     {$SYNTH_LIBS $SYNTH_MACRO_LIBS}
set lefs     {$SYNTH_LEFS}
set defines  {$SYNTH_DEFINES}
set params   {$PNR_PARAMS}
source $(dirname "$(realpath "$0")")/read_design.tcl

# Reference for the equivalence check, as written before any optimisation
write_reference -findings \$out/eq/in/ref.found \$out/eq/in/ref.v

read_sdc $(realpath "$(dirname "$config")/../gsw.sdc")
synthesize -stages \$out/eq/in/stages
write_netlist \$out/netlist.v

report_results
report_cell_usage > \$out/synth_cells.rpt

set area 0.0
set macros 0
set cells [get_cells *]
foreach cell \$cells {
  set area [expr {\$area + [get_property \$cell area]}]
  if {[get_property \$cell is_macro]} { incr macros }
}
set chan [open \$out/synth_figures.txt w]
puts \$chan [format "%-18s %d"   synth_cells    [llength \$cells]]
puts \$chan [format "%-18s %d"   synth_macros   \$macros]
puts \$chan [format "%-18s %.1f" synth_area_um2 \$area]
close \$chan
EOF

(cd "$out" && gatesyn synth.tcl) > "$out/synth.log" 2>&1 || {
  echo "synthesis of $top stopped, see $out/synth.log" >&2
  grep -E "ERROR|Error" "$out/synth.log" | head -n 20 >&2 || true
  exit 1
}
synth_end=$(date +%s)

cells=$(awk '$1 == "synth_cells" {print $2}' "$out/synth_figures.txt")
if (( cells > PNR_CELL_LIMIT )); then
  {
    printf '%-18s %s\n' unit "$top"
    printf '%-18s %s\n' parameters "${PNR_PARAMS:-default}"
    cat "$out/synth_figures.txt"
    printf '%-18s %s\n' layout "SKIPPED over $PNR_CELL_LIMIT cells"
    printf '%-18s %d\n' synth_time_s $((synth_end - start))
    printf '%-18s %s\n' layout_verdict FAIL
  } > "$out/summary.txt"
  cat "$out/summary.txt"
  exit 1
fi

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# Every stage from floorplan to finish runs on the router named above. The
# netlist and constraints of synthesis are given as made, so the flow's own
# synthesis step only copies them. The virtual clock of the ports follows
# the arrival of the clock at the registers from the tree on.
flow_vars=(
  -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$config"
  WORK_HOME="$out/flow"
  PNR_UNIT="$top"
  PNR_NETLIST="$out/netlist.v"
  OPENROAD_EXE="$PNR_ROUTER"
  NUM_CORES="$PNR_CORES"
  POST_FLOORPLAN_TCL="$(dirname "$(realpath "$0")")/pnr_align.tcl"
)
(cd "$out" && make "${flow_vars[@]}" finish) > "$out/flow.log" 2>&1 || {
  echo "layout of $top stopped, see $out/flow.log" >&2
  grep -E "ERROR|Error" "$out/flow.log" | head -n 20 >&2 || true
  flow_failed=1
}
flow_end=$(date +%s)

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
reports=$out/flow/reports/asap7/$top/base
results=$out/flow/results/asap7/$top/base
{
  printf '%-18s %s\n' unit "$top"
  printf '%-18s %s\n' parameters "${PNR_PARAMS:-default}"
  cat "$out/synth_figures.txt"
  if [[ -f $reports/pnr_figures.txt ]]; then
    cat "$reports/pnr_figures.txt"
  else
    printf '%-18s %s\n' layout "FAILED"
  fi
  printf '%-18s %d\n' synth_time_s $((synth_end - start))
  printf '%-18s %d\n' layout_time_s $((flow_end - synth_end))
} > "$out/summary.txt"

if [[ -f $results/6_final.v ]]; then
  cp "$results/6_final.v" "$out/eq/in/routed.v"
fi

verdict=PASS
if [[ ${flow_failed:-0} == 1 || ! -f $reports/pnr_figures.txt ]] \
   || ! awk '
        $1 == "nets_unrouted" && $2 != 0 {bad = 1}
        $1 == "route_drc"     && $2 != 0 {bad = 1}
        $1 ~ /^(setup|hold)_wns_ps_/ && $2 < 0 {bad = 1}
        END {exit bad}' "$reports/pnr_figures.txt"; then
  verdict=FAIL
fi
printf '%-18s %s\n' layout_verdict "$verdict" >> "$out/summary.txt"
cat "$out/summary.txt"
[[ $verdict == PASS ]]
