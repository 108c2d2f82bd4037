#!/usr/bin/env bash
# ============================================================================
# run.sh : run each planted fault against its test
# ============================================================================
# usage: run.sh OUTDIR JOBS SIM_RUN [UNITS] [TABLE]
#   UNITS and TABLE default to units.txt and table.tsv beside this script.
set -uo pipefail

outdir=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=$2
sim_run=$3
here=$(cd "$(dirname "$0")" && pwd)
units=$(realpath "${4:-$here/units.txt}")
table=$(realpath "${5:-$here/table.tsv}")
root=$(cd "$here/../.." && pwd)
results=$(dirname "$outdir")/results/mutants.txt
mkdir -p "$(dirname "$results")"
: > "$results"

[[ -f $units ]] || { echo "no units have mutants yet"; exit 0; }

# ----------------------------------------------------------------------------
# Shared copy
# ----------------------------------------------------------------------------
# One copy holds every row whose line can be rewritten as a selection between
# its old and new text, so each testbench compiles once into the cache and
# +MUTANT picks the fault. A row that cannot be rewritten gets a copy of its own.
shared=$outdir/shared
cache=$outdir/cache
rm -rf "$shared" "$cache" "$outdir"/[0-9]*
printf '# id\ttest\tCPU seconds\n' > "$outdir/cpu.tsv"
mkdir -p "$shared"
cp -r "$root/rtl" "$root/dv" "$shared/"
sed -i '1i ../dv/mutants/gsw_mutant_pkg.sv' "$shared/rtl/gsw_pkg.f"
rows=$(grep -v '^#' "$table" | awk -F '\t' '$8 != "proof" { print $1, $2 }' |
       while read -r id unit; do grep -q -w "^$unit" "$units" && echo "$id"; done)
# shellcheck disable=SC2086
python3 "$here/share.py" "$shared" "$table" $rows > "$outdir/shared.txt" ||
  { echo "FAIL mutants.shared copy not written" | tee "$results"; exit 1; }

mutate_one() {
  local id=$1 file=$3 line=$4 old=$6 new=$7 test=$8
  local tree=$shared select=+MUTANT=$id cache_dir=$cache
  local TIMEFORMAT="%U %S" status
  if [[ $test == proof ]]; then
    { time "$here/prove.sh" "$id" "$outdir/proof" > "$outdir/proof_$id.log" 2>&1; } \
      2> "$outdir/$id.time"
    status=$?
    awk -v id="$id" '{ printf "%s\tproof\t%.1f\n", id, $1 + $2 }' "$outdir/$id.time" >> "$outdir/cpu.tsv"
    if ((status == 0)); then
      echo "PASS mutant.$id proved equivalent"
    else
      echo "FAIL mutant.$id not proved"
    fi
    return
  fi

  # Copy of its own
  if ! grep -q -x "$id" "$outdir/shared.txt"; then
    tree=$outdir/$id
    select=""
    cache_dir=""
    mkdir -p "$tree"
    cp -r "$root/rtl" "$root/dv" "$tree/"
    local before after
    before=$(sed -n "${line}p" "$tree/$file")
    after=${before/"$old"/"$new"}
    if [[ $before == "$after" ]]; then
      echo "FAIL mutant.$id line no longer holds the text"
      return
    fi
    awk -v n="$line" -v text="$after" 'NR == n { print text; next } { print }' "$tree/$file" \
      > "$tree/$file.new"
    mv "$tree/$file.new" "$tree/$file"
  fi

  local list name top seed plusargs filelist
  for list in "$tree"/dv/tests/tests.list "$tree"/dv/unit/*/tests.list; do
    while read -r name top seed plusargs; do
      [[ $name == "$test" ]] || continue
      filelist=$(dirname "$list")/files.f
      [[ $list == "$tree/dv/tests/tests.list" ]] && filelist=$tree/dv/tb/files.f
      # The first error decides the kill, so the run stops there
      { time env -C "$tree" SIM_CACHE="$cache_dir" SIM_ERROR_LIMIT=1 timeout 1200 \
          "$sim_run" "$filelist" "$top" "$seed" x $plusargs $select > "$outdir/$id.log" 2>&1; } \
        2> "$outdir/$id.time"
      awk -v id="$id" -v test="$test" '{ printf "%s\t%s\t%.1f\n", id, test, $1 + $2 }' \
        "$outdir/$id.time" >> "$outdir/cpu.tsv"
      if grep -q -E "^RESULT: FAIL|Time:" "$outdir/$id.log"; then
        echo "PASS mutant.$id killed by $test"
      elif grep -q -P "^$id\t" "$here/waivers.tsv"; then
        echo "WAIVED mutant.$id survived $test"
      else
        echo "FAIL mutant.$id survived $test"
      fi
      [[ $tree == "$shared" ]] || rm -rf "$tree"
      return
    done < "$list"
  done
  echo "FAIL mutant.$id test $test not found"
}
export -f mutate_one
export outdir root sim_run here shared cache

# ----------------------------------------------------------------------------
# Longest first
# ----------------------------------------------------------------------------
# Rows are ranked by the watchdog bound of their test, top-level tests ahead
# of unit tests, and proofs go at the end.
declare -A rank
for list in "$root"/dv/tests/tests.list "$root"/dv/unit/*/tests.list; do
  level=1
  [[ $list == "$root/dv/tests/tests.list" ]] && level=2
  while read -r name top seed plusargs; do
    [[ -z ${name:-} || $name == \#* ]] && continue
    bound=0
    for arg in $plusargs; do
      [[ $arg == +WATCHDOG=* ]] && bound=${arg#+WATCHDOG=}
    done
    rank[$name]="$level $bound"
  done < "$list"
done

grep -v '^#' "$table" |
  while IFS=$'\t' read -r id unit file line class old new test; do
    grep -q -w "^$unit" "$units" || continue
    printf '%s %s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "${rank[$test]:-0 0}" \
      "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$test"
  done |
  sort -s -n -r -k 1,1 -k 2,2 | cut -d ' ' -f 3- |
  while IFS=$'\t' read -r id unit file line class old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$test"
  done |
  xargs -0 -n 8 -P "$jobs" bash -c 'mutate_one "$@"' _ > "$results.raw"
rm -rf "$cache"

# A survivor named in the known issues is reported as known, not as a failure
while read -r verdict name rest; do
  if [[ $verdict == FAIL && $rest == survived* ]] &&
     grep -q "^$name " "$root/dv/known_issues.txt" 2> /dev/null; then
    verdict=KNOWN
  fi
  echo "$verdict $name $rest"
done < "$results.raw" > "$results"
rm -f "$results.raw"

sort -V "$results"
! grep -q ^FAIL "$results"
