#!/usr/bin/env bash
# ============================================================================
# run.sh : run every proof of dv/formal
# ============================================================================
# usage: run.sh OUTDIR [JOBS]
#   Each .sby file is one proof, run in OUTDIR/NAME. A proof passes only when
#   it ends in PASS; a failed, undecided or timed-out proof fails. A failure
#   whose formal.NAME line is in dv/known_issues.txt is recorded as KNOWN.
#   A proof listed there as undecided still runs, with the shorter limit
#   FORMAL_KNOWN_TIMEOUT, so that it cannot hold the suite for the full limit.
set -uo pipefail

outdir=$1
jobs=${2:-2}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
results=$root/build/results/formal.txt
limit=${FORMAL_TIMEOUT:-2400}
known_limit=${FORMAL_KNOWN_TIMEOUT:-600}
mkdir -p "$outdir" "$(dirname "$results")"
: > "$results"

prove_one() {
  local name=$1
  local verdict=FAIL
  local seconds=$limit
  if grep -q "^formal\.$name[[:space:]]" "$root/dv/known_issues.txt"; then
    seconds=$known_limit
  fi
  if (cd "$here" && timeout "$seconds" sby -f -d "$outdir/$name" "$name.sby" \
        > "$outdir/$name.log" 2>&1) && grep -q "DONE (PASS" "$outdir/$name.log"; then
    verdict=PASS
  elif grep -q "^formal\.$name[[:space:]]" "$root/dv/known_issues.txt"; then
    verdict=KNOWN
  fi
  echo "$verdict formal.$name"
}
export -f prove_one
export here outdir root limit known_limit

find "$here" -maxdepth 1 -name "*.sby" -printf "%f\n" | sed 's/[.]sby$//' | sort \
  | xargs -P "$jobs" -I{} bash -c 'prove_one {}' >> "$results"

sort -k2 -o "$results" "$results"
cat "$results"
grep -q . "$results" && ! grep -q ^FAIL "$results"
