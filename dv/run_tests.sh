#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run every listed test and record the verdicts
# ============================================================================
# usage: run_tests.sh OUTDIR JOBS SIM_RUN
#   Every line of dv/tests/tests.list, dv/bfm/tests.list and
#   dv/unit/*/tests.list is "NAME TOP SEED [PLUSARGS...]". Top-level tests also
#   run from a random start state, and those named in dv/tests/verilator.list
#   also in Verilator. A test passes when it exits cleanly and prints
#   "RESULT: PASS NAME" with its own name or the name given by +TEST. A failing
#   test named in dv/known_issues.txt is recorded as KNOWN, not FAIL.
set -uo pipefail

outdir=$1
jobs=$2
sim_run=$3
dv=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$outdir/logs"

# Runs: NAME FILELIST TOP SEED INIT PLUSARGS
runs=$outdir/runs.txt
vruns=$outdir/verilator_runs.txt
: > "$runs"
: > "$vruns"
for list in "$dv"/tests/tests.list "$dv"/bfm/tests.list "$dv"/unit/*/tests.list; do
  [[ -f $list ]] || continue
  listdir=$(dirname "$list")
  filelist=$listdir/files.f
  [[ $listdir == "$dv/tests" ]] && filelist=$dv/tb/files.f
  while read -r name top seed plusargs; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    echo "$name $filelist $top $seed x ${plusargs:-}" >> "$runs"
    if [[ $listdir == "$dv/tests" ]]; then
      echo "$name.rinit $filelist $top $seed random ${plusargs:-}" >> "$runs"
      if grep -q -x "$name" "$dv/tests/verilator.list"; then
        echo "$name.vl $filelist $top $seed verilator ${plusargs:-}" >> "$vruns"
      fi
    fi
  done < "$list"
done

# Verilator build of the top-level testbench, once, beside the simulator runs.
# The testbench's largest generated function compiles far faster without
# optimisation, which outweighs the slower run of the few tests listed.
vdir=$outdir/verilator
mkdir -p "$vdir"
if [[ -s $vruns ]]; then
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS -O0 --output-split 20000 --output-split-cfuncs 2000 \
    -j "$jobs" -Mdir "$vdir" -F "$dv/tb/files.f" --top-module tb_top \
    -o tb_top > "$outdir/logs/verilator_build.log" 2>&1 &
  vbuild=$!
fi

run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4 init=$5
  shift 5
  local log=$outdir/logs/$name.log
  local status=0
  if [[ $init == verilator ]]; then
    if [[ -x $outdir/verilator/tb_top ]]; then
      (cd "$outdir/verilator" && timeout 1200 ./tb_top +verilator+seed+"$seed" "$@") > "$log" 2>&1 || status=$?
    else
      echo "no Verilator binary" > "$log"
      status=1
    fi
  else
    (cd "$outdir" && timeout 1200 "$sim_run" "$filelist" "$top" "$seed" "$init" "$@") > "$log" 2>&1 || status=$?
  fi
  local base=${name%.rinit}
  base=${base%.vl}
  local arg selected=$base
  for arg in "$@"; do
    [[ $arg == +TEST=* ]] && selected=${arg#+TEST=}
  done
  if [[ $status -eq 0 ]] && grep -q -x -E "RESULT: PASS ($base|$selected)" "$log" &&
     ! grep -q "^RESULT: FAIL" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name"
  fi
}
export -f run_one
export outdir sim_run

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$runs" > "$outdir/verdicts.txt"

if [[ -s $vruns ]]; then
  if ! wait "$vbuild"; then
    echo "Verilator build failed, see $outdir/logs/verilator_build.log"
    tail -n 20 "$outdir/logs/verilator_build.log"
  fi
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$vruns" >> "$outdir/verdicts.txt"
fi

# Known issues
results=$outdir/../results/test.txt
mkdir -p "$(dirname "$results")"
: > "$results"
while read -r verdict name; do
  base=${name%.rinit}
  base=${base%.vl}
  if [[ $verdict == FAIL ]] && grep -q "^$base " "$dv/known_issues.txt" 2>/dev/null; then
    verdict=KNOWN
  fi
  echo "$verdict $name" >> "$results"
done < <(sort -k2 "$outdir/verdicts.txt")

grep -h "^FIGURE:" "$outdir"/logs/*.log 2>/dev/null | sort -u
cat "$results"
echo "$(grep -c ^PASS "$results") passed, $(grep -c ^FAIL "$results") failed, $(grep -c ^KNOWN "$results") known issues"
! grep -q ^FAIL "$results"
