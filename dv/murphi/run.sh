#!/usr/bin/env bash
# ============================================================================
# run.sh : check every protocol model with rumur
# ============================================================================
# usage: run.sh OUTDIR
set -uo pipefail

outdir=$1
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$outdir"
command -v rumur > /dev/null || { echo "rumur is missing (Debian package rumur)"; exit 1; }

failed=0
for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  if rumur --output "$outdir/$name.c" "$model" &&
     cc -O2 -mcx16 -o "$outdir/$name" "$outdir/$name.c" -lpthread &&
     timeout 300 "$outdir/$name" > "$outdir/$name.log" 2>&1 &&
     grep -q "No error found" "$outdir/$name.log"; then
    echo "PASS model.$name $(grep -o '[0-9]* states,' "$outdir/$name.log" | tail -n 1)"
  else
    echo "FAIL model.$name"
    grep -E "error|Assertion|deadlock" "$outdir/$name.log" | head -n 5
    failed=1
  fi
done
exit $failed
