#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw planted-fault lines and append them to the table
# ============================================================================
# usage: draw.sh UNIT COUNT SEED TEST FILE...
#   Draws COUNT lines of the named RTL files with shuf, half of them control
#   lines (conditions, state and enables), and gives each the first operator of
#   the fixed list below that applies. Rows are appended to table.tsv; a row
#   once drawn is never redrawn or removed.
set -euo pipefail

unit=$1
count=$2
seed=$3
test=$4
shift 4
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/table.tsv

# Fixed operator list: old text, new text
operators=(
  " == @ != "
  " != @ == "
  " && @ || "
  " || @ && "
  " < @ <= "
  " > @ >= "
  "1'b1@1'b0"
  "1'b0@1'b1"
  " + 1@ - 1"
  "'0;@'1;"
  "(!@("
)

candidates() {
  local file
  for file in "$@"; do
    # Reset branches hold only reset values, which the tests cannot observe
    awk '/if \(!rst_ni\)/ { skip = 1; next } skip && /end else/ { skip = 0 } !skip { print FNR ":" $0 }' "$root/$file" |
      grep -v -E '^[0-9]+:\s*(//|`|assert|cover|\$)' |
      grep -v -E 'GSW_ASSERT|GSW_COVER|localparam|parameter|typedef|rst_n' |
      sed "s|^|$file:|"
  done
}

pick_operator() {
  local text=$1 entry old
  for entry in "${operators[@]}"; do
    old=${entry%%@*}
    if [[ $text == *"$old"* ]]; then
      echo "$entry"
      return 0
    fi
  done
  return 1
}

# Ids follow the largest in the table, because rows whose lines are gone leave it
next_id=$(( $(grep -v '^#' "$table" | cut -f 1 | sort -n | tail -n 1) + 1 ))
control=$(( (count + 1) / 2 ))
data=$(( count - control ))

draw_class() {
  local class=$1 wanted=$2 pattern=$3
  shift 3
  local found=0
  while IFS= read -r row && (( found < wanted )); do
    local file=${row%%:*}
    local rest=${row#*:}
    local line=${rest%%:*}
    local text=${rest#*:}
    grep -q -P "^\d+\t$unit\t$file\t$line\t" "$table" 2> /dev/null && continue
    local entry
    entry=$(pick_operator "$text") || continue
    printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
      "${entry%%@*}" "${entry#*@}" "$test" >> "$table"
    next_id=$((next_id + 1))
    found=$((found + 1))
  done < <(candidates "$@" | grep -E "$pattern" | shuf --random-source=<(yes "$seed"))
}

draw_class control "$control" 'if \(|case|state|_valid|enable| \? ' "$@"
draw_class data "$data" '^[^:]+:[0-9]+:[^?]*$' "$@"
