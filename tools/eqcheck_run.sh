#!/usr/bin/env bash
# ============================================================================
# eqcheck_run.sh : prove a routed unit equal to its RTL
# ============================================================================
# usage: eqcheck_run.sh UNITDIR TOP
# UNITDIR is the folder of pnr_run.sh, whose eq/in holds the reference, the
# routed netlist and the stages of synthesis.
set -uo pipefail

unit=$(realpath "$1")
top=$2

: "${SYNTH_LIBS:?}"
: "${SYNTH_MACRO_LIBS:=}"
: "${EQ_BUDGET_S:=1800}"
: "${EQ_THREADS:=${PNR_CORES:-3}}"

work=$unit/eq
rm -f "$work/job.yaml" "$work/eq.log" "$work/report.json" "$work/verdict.txt"

if [[ ! -f $work/in/routed.v || ! -f $work/in/ref.v ]]; then
  printf '%-18s %s\n' equivalence "FAIL no routed netlist or reference" | tee "$work/verdict.txt"
  exit 1
fi

# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------
# The checker takes its inputs from a folder below the one it runs in, by
# paths relative to it. Every library is listed because the routed netlist
# holds the hold buffers and resized cells of layout.
libs=""
for lib in $SYNTH_LIBS $SYNTH_MACRO_LIBS; do
  libs+="'$lib', "
done
libs=${libs%, }

# An x, an undriven net or a case without a full match in the RTL lets any
# value of the netlist pass there, as synthesis was free to choose it
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found" 2>/dev/null; then
  golden_x=dont_care
fi

boxes=""
if [[ -f $work/in/ref.v.boxes ]]; then
  boxes=", 'in/ref.v.boxes'"
fi

cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v'$boxes]
  - ['in/routed.v'$boxes]
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: 'report.json'
threads: $EQ_THREADS
budget_wall_s: $EQ_BUDGET_S
EOF

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
start=$(date +%s)
(cd "$work" && eqcheck --config job.yaml) > "$work/eq.log" 2>&1
status=$?
elapsed=$(( $(date +%s) - start ))

# Only a proof passes: a difference, no answer or a refused input all fail
case $status in
  0) verdict=PASS ;;
  1) verdict="FAIL not equivalent" ;;
  2) verdict="FAIL no answer" ;;
  *) verdict="FAIL exit $status" ;;
esac

{
  printf '%-18s %s\n' equivalence "$verdict"
  printf '%-18s %d\n' equivalence_time_s "$elapsed"
  printf '%-18s %s\n' equivalence_x "$golden_x"
} > "$work/verdict.txt"
cat "$work/verdict.txt"
[[ $status == 0 ]]
