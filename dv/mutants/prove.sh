#!/usr/bin/env bash
# ============================================================================
# prove.sh : prove a planted fault equivalent to the original module
# ============================================================================
# usage: prove.sh ID OUTDIR
#   The row's module is read twice, as written and with the fault applied,
#   each flattened with its memories mapped and its asynchronous resets made
#   synchronous. A row of proofs.tsv may name an enclosing module to read
#   instead, and submodules of it to keep closed, which are matched as whole
#   instances. Nets of the same name are matched, except those listed for the
#   row, and every match and output is proved by induction. Exit 0 means
#   proved.
set -euo pipefail

id=$1
outdir=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)

row=$(grep -P "^$id\t" "$here/table.tsv") || { echo "no row $id"; exit 2; }
IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"
proof=$(grep -P "^$id\t" "$here/proofs.tsv") || { echo "no proof for row $id"; exit 2; }
IFS=$'\t' read -r _ unmatched context closed _ <<< "$proof"
module=$(basename "$file" .sv)
[[ $context == - ]] || module=$context

# Closed submodules stay whole, so the reader keeps the hierarchy for them
read_options=""
close_step=""
if [[ $closed != - ]]; then
  read_options="--keep-hierarchy"
  close_step="blackbox $(tr ',' '\n' <<< "$closed" | sed 's/$/$*/' | tr '\n' ' ')"
fi

# Faulty copy of the RTL
work=$outdir/$id
rm -rf "$work"
mkdir -p "$work"
cp -rL "$root/rtl" "$work/"
before=$(sed -n "${line}p" "$work/$file")
after=${before/"$old"/"$new"}
[[ $before != "$after" ]] || { echo "line $line of $file no longer holds the text"; exit 2; }
awk -v n="$line" -v text="$after" 'NR == n { print text; next } { print }' "$work/$file" \
  > "$work/$file.new"
mv "$work/$file.new" "$work/$file"
tr ',' '\n' <<< "$unmatched" > "$work/unmatched.txt"

# Both designs flattened, then matched and proved
cat > "$work/prove.ys" << EOF
read_slang -D SYNTHESIS $read_options -F $root/rtl/gsw_top.f --top $module
hierarchy -top $module
$close_step
proc
flatten
memory -nomap
memory_map
async2sync
opt_clean
rename $module gold
design -stash original
read_slang -D SYNTHESIS $read_options -F $work/rtl/gsw_top.f --top $module
hierarchy -top $module
$close_step
proc
flatten
memory -nomap
memory_map
async2sync
opt_clean
rename $module gate
design -copy-from original -as gold gold
equiv_make -blacklist $work/unmatched.txt gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 4 -ignore-unknown-cells
equiv_induct -seq 4 -ignore-unknown-cells
equiv_status -assert
EOF

if yosys -q -l "$work/prove.log" "$work/prove.ys" > /dev/null 2>&1; then
  echo "proved: $file:$line"
else
  grep -E "Unproven|ERROR" "$work/prove.log" | head -n 5
  exit 1
fi
