#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the listed tests and record the verdicts
# ============================================================================
# usage: run_tests.sh OUTDIR JOBS SIM_RUN COCOTB_RUN [test|regress]
set -uo pipefail

mkdir -p "$1"
outdir=$(cd "$1" && pwd)
jobs=$2
sim_jobs=$((jobs / ${SIM_CORES:-1}))
((sim_jobs > 0)) || sim_jobs=1
sim_run=$3
cocotb_run=$4
scope=${5:-test}
dv=$(cd "$(dirname "$0")" && pwd)
case $scope in
  test | regress) ;;
  *)
    echo "unknown scope $scope"
    exit 1
    ;;
esac
rm -rf "$outdir/coverage"
mkdir -p "$outdir/logs" "$outdir/coverage"

# ----------------------------------------------------------------------------
# Runs: NAME FILELIST TOP SEED INIT PLUSARGS
# ----------------------------------------------------------------------------
# Every line runs once in Verilator, where the top-level testbench starts
# from a random state. In the simulator, make test runs the first line of each
# test four-state and leaves the further seeds of that test to Verilator.
# make regress runs every line four-state and every top-level line from a
# random start as well. The simulator's random-start runs compile the
# testbench each time, and on a two-core machine they and the further seeds
# would hold CI past its bound.
declare -A seen
runs=$outdir/runs.txt
vruns=$outdir/verilator_runs.txt
vbuilds=$outdir/verilator_builds.txt
: > "$runs"
: > "$vruns"
: > "$vbuilds"
while read -r name top seed module; do
  [[ -z ${name:-} || $name == \#* ]] && continue
  echo "$name $dv/cocotb/files.f $top $seed cocotb $module" >> "$runs"
done < "$dv/cocotb/tests.list"
for list in "$dv"/tests/tests.list "$dv"/bfm/tests.list "$dv"/unit/*/tests.list; do
  [[ -f $list ]] || continue
  listdir=$(dirname "$list")
  filelist=$listdir/files.f
  init=zero
  if [[ $listdir == "$dv/tests" ]]; then
    filelist=$dv/tb/files.f
    init=random
  fi
  while read -r name top seed plusargs; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    test_name=$name
    for arg in ${plusargs:-}; do
      [[ $arg == +TEST=* ]] && test_name=${arg#+TEST=}
    done
    if [[ -z ${seen[$top.$test_name]:-} || $scope == regress ]]; then
      echo "$name $filelist $top $seed x ${plusargs:-}" >> "$runs"
    fi
    seen[$top.$test_name]=1
    if [[ $init == random && $scope == regress ]]; then
      echo "$name.rinit $filelist $top $seed random ${plusargs:-}" >> "$runs"
    fi
    echo "$name.vl $filelist $top $seed verilator ${plusargs:-}" >> "$vruns"
    grep -q "^$top " "$vbuilds" || echo "$top $filelist $init" >> "$vbuilds"
  done < "$list"
done

# Longest first: the cocotb test, then by watchdog bound, in list order
longest_first() {
  awk '{ bound = 0
         for (i = 6; i <= NF; i++) if ($i ~ /^[+]WATCHDOG=/) bound = substr($i, 11)
         if ($5 == "cocotb") bound = 1e12
         print bound, $0 }' "$1" | sort -s -n -r -k 1,1 | cut -d " " -f 2- > "$1.sorted"
  mv "$1.sorted" "$1"
}
longest_first "$runs"
longest_first "$vruns"

# ----------------------------------------------------------------------------
# Verilator builds, one per testbench, beside the simulator runs
# ----------------------------------------------------------------------------
# Verilator's gate optimisation is left off, because on the tests' long
# coroutines it took over ten minutes of a top-level build. The per-cycle code
# is compiled at -O1 and the set-up code at -O0. At -O0 the 17 runs of tb_buf
# took 47 CPU seconds against 7, for a build of 110 against 229, and the
# longest top-level runs met the 20-minute limit on a loaded machine.
# The C++ files are compiled one by one, not in as many groups as there are
# jobs. Grouped, the top-level build leaves a few units of tens of megabytes
# to the end, and with two groups the compiler ran out of memory on one.
build_one() {
  local top=$1 filelist=$2 init=$3
  local start=$SECONDS
  local status=0
  local options=()
  [[ $init == random ]] && options=(+define+GSW_RANDOM_INIT --x-initial unique)
  rm -rf "$outdir/verilator/$top"
  mkdir -p "$outdir/verilator/$top"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -fno-gate --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -j "$jobs" \
    --coverage-line --coverage-user "${options[@]}" \
    -Mdir "$outdir/verilator/$top" -F "$filelist" --top-module "$top" -o "$top" \
    > "$outdir/logs/verilator_build_$top.log" 2>&1 || status=$?
  if [[ $status -eq 0 ]]; then
    echo "Verilator build of $top: $((SECONDS - start)) s"
  else
    echo "Verilator build of $top failed, see $outdir/logs/verilator_build_$top.log"
    tail -n 20 "$outdir/logs/verilator_build_$top.log"
  fi
}
export -f build_one
export outdir jobs

# ----------------------------------------------------------------------------
# Runs and verdicts
# ----------------------------------------------------------------------------
# A run passes when it exits cleanly and prints RESULT: PASS with its own name
# or the name given by +TEST
run_one() {
  local name=$1 filelist=$2 top=$3 seed=$4 init=$5
  shift 5
  local log=$outdir/logs/$name.log
  local status=0
  if [[ $init == cocotb ]]; then
    (cd "$outdir" && timeout 1200 "$cocotb_run" "$filelist" "$top" "$seed" "$1" "$name") \
      > "$log" 2>&1 || status=$?
  elif [[ $init == verilator ]]; then
    local binary=$outdir/verilator/$top/$top
    local start=()
    grep -q "^$top .* random$" "$outdir/verilator_builds.txt" && start=(+verilator+rand+reset+2)
    if [[ -x $binary ]]; then
      (cd "$outdir/verilator/$top" && timeout 1200 "$binary" +verilator+seed+"$seed" "${start[@]}" \
         +verilator+coverage+file+"$outdir/coverage/$name.dat" "$@") \
        > "$log" 2>&1 || status=$?
    else
      echo "no Verilator binary for $top" > "$log"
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
    # A run killed by a signal leaves no output of its own, so the status is
    # kept with the log
    echo "exit status $status" >> "$log"
    echo "FAIL $name"
  fi
}
export -f run_one
export sim_run cocotb_run vruns

# ----------------------------------------------------------------------------
# Verilator lanes, then the simulator runs beside them
# ----------------------------------------------------------------------------
# Each testbench's Verilator runs start as soon as its own build is done,
# because the top-level build is the longest step of the suite
build_and_run() {
  local top=$1 filelist=$2 init=$3
  build_one "$top" "$filelist" "$init"
  local start=$SECONDS
  awk -v top="$top" '$3 == top' "$vruns" |
    xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ > "$outdir/verdicts_$top.txt"
  echo "Verilator runs of $top: $((SECONDS - start)) s"
}
export -f build_and_run

# The largest testbench goes first. Two build at a time where there are four
# cores or more, because a second build beside the top-level one on two cores
# only delays it.
lanes=$((jobs >= 4 ? 2 : 1))
rm -f "$outdir"/verdicts_*.txt
vlanes=
if [[ -s $vbuilds ]]; then
  { grep "^tb_top " "$vbuilds"; grep -v "^tb_top " "$vbuilds"; } |
    xargs -P "$lanes" -L 1 bash -c 'build_and_run "$@"' _ > "$outdir/logs/verilator_lanes.log" 2>&1 &
  vlanes=$!
fi

# The simulator keeps the compiled testbenches of the four-state runs here
export SIM_CACHE=$outdir/sim_cache
rm -rf "$SIM_CACHE"

# The Verilator lanes hold the long path of the suite, so the simulator runs
# yield to them and take the cores they leave
start=$SECONDS
nice -n 5 xargs -P "$sim_jobs" -L 1 bash -c 'run_one "$@"' _ < "$runs" > "$outdir/verdicts.txt"
echo "Simulator runs: $((SECONDS - start)) s"
rm -rf "$SIM_CACHE"

if [[ -n $vlanes ]]; then
  wait "$vlanes"
  cat "$outdir/logs/verilator_lanes.log"
  cat "$outdir"/verdicts_*.txt >> "$outdir/verdicts.txt"
  echo "Verilator builds and runs: $((SECONDS - start)) s"
fi

# Known issues, where a line NAME.vl covers the Verilator run alone
results=$outdir/../results/$scope.txt
mkdir -p "$(dirname "$results")"
: > "$results"
while read -r verdict name; do
  base=${name%.rinit}
  base=${base%.vl}
  if [[ $verdict == FAIL ]] && awk -v base="$base" -v name="$name" '
       $1 == base || ($1 == name && name ~ /[.]vl$/) { found = 1 }
       END { exit !found }' "$dv/known_issues.txt" 2>/dev/null; then
    verdict=KNOWN
  fi
  echo "$verdict $name" >> "$results"
done < <(sort -k2 "$outdir/verdicts.txt")

# Figures, each with the run that printed it
(cd "$outdir/logs" && grep -H "^FIGURE:" -- *.log 2>/dev/null | sed 's/[.]log:FIGURE:/:/' | sort)
cat "$results"
echo "$(grep -c ^PASS "$results") passed, $(grep -c ^FAIL "$results") failed, $(grep -c ^KNOWN "$results") known issues"
! grep -q ^FAIL "$results"
