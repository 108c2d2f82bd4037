#!/usr/bin/env bash
# ============================================================================
# gate_run.sh : top-level test with one slice as its netlist
# ============================================================================
# usage: gate_run.sh OUTDIR SLICE [TEST SEED]
# SLICE is gsw_port, gsw_core or gsw_ctrl. Its synthesized netlist takes the
# place of its RTL in the top level, the other slices stay at RTL, and the
# test runs in four states from X. A checker bound to the top level fails the
# run if a control output of the slice is unknown after reset.
# GATE_NETLIST names a netlist of the slice made earlier (not for gsw_port,
# which is built once for each PORT_ID); otherwise the slice is synthesized
# here, or taken from OUTDIR when GATE_REUSE=1.
set -euo pipefail

out=$1
slice=$2
test=${3:-mem_write}
seed=${4:-1}

root=$(realpath "$(dirname "$0")/..")
: "${FLOW_HOME:?}"
: "${GATE_NETLIST:=}"
: "${GATE_REUSE:=0}"
: "${GATE_THREADS:=2}"
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

case $slice in
  gsw_port) part=port ;;
  gsw_core) part=core ;;
  gsw_ctrl) part=ctrl ;;
  *) echo "unknown slice $slice" >&2; exit 1 ;;
esac

mkdir -p "$out"
out=$(realpath "$out")
rm -f "$out/summary.txt" "$out/sim.log" "$out/files.f" "$out/netlist.v"
start=$(date +%s)

fail() {
  {
    printf '%-18s %s\n' gate_slice "$slice"
    printf '%-18s %s\n' gate_test "$test seed $seed from X"
    printf '%-18s %s\n' gate_verdict "FAIL $1"
  } | tee "$out/summary.txt"
  exit 1
}

# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------
# Every module of a netlist is renamed with a suffix, so that netlists of one
# slice built with different parameters, and the RTL of the other slices,
# never share a module name. The timing verdict of synthesis is not judged.
synthesize() {
  local dir=$1
  local params=$2
  if [[ $GATE_REUSE == 1 && -f $dir/netlist.v ]]; then
    return 0
  fi
  SYNTH_THREADS=$GATE_THREADS SYNTH_PARAMS="$params" \
    "$root/tools/synth_run.sh" "$root/rtl/$slice.f" "$slice" "$root/syn/gsw.sdc" \
    "$dir" > "$dir.out" 2>&1 || true
  [[ -f $dir/netlist.v ]]
}

rename_modules() {
  local netlist=$1
  local suffix=$2
  awk -v suffix="$suffix" '
    NR == FNR {
      if ($1 == "module") { name = $2; sub(/\(.*/, "", name); names[name] = 1 }
      next
    }
    # Names may hold characters special to a pattern, so they are spliced
    $1 == "module" { name = $2; sub(/\(.*/, "", name) }
    $1 != "module" { name = $1 }
    name in names {
      at = index($0, name)
      $0 = substr($0, 1, at - 1) name suffix substr($0, at + length(name))
    }
    { print }' "$netlist" "$netlist"
}

cells=0
if [[ $slice == gsw_port ]]; then
  # One netlist for each PORT_ID, chosen by a wrapper of the slice's name.
  # The wrapper copies the ports of the top, which need not come first.
  for id in 0 1 2 3 4 5 6 7; do
    mkdir -p "$out/syn_$id"
    synthesize "$out/syn_$id" "PORT_ID=$id" || fail "no netlist of $slice PORT_ID=$id"
    rename_modules "$out/syn_$id/netlist.v" "_id$id" >> "$out/netlist.v"
    cells=$(( cells + $(awk '$1 == "cells" {print $2}' "$out/syn_$id/figures.txt") ))
  done
  awk '
    /^module gsw_port[ (]/ { header = 1; sub(/^module [^(]*/, "module gsw_port #(parameter int unsigned PORT_ID = 0) ") }
    header { print; if (/\);/) { header = 0; ports = 1 } next }
    ports && ($1 == "input" || $1 == "output" || $1 == "inout") { print; next }
    ports { exit }
  ' "$out/syn_0/netlist.v" > "$out/wrapper.v"
  {
    echo "  case (PORT_ID)"
    for id in 0 1 2 3 4 5 6 7; do
      echo "    $id: begin : g_id$id gsw_port_id$id u_gate (.*); end"
    done
    echo "    default: begin : g_none end"
    echo "  endcase"
    echo "endmodule"
  } >> "$out/wrapper.v"
  cat "$out/wrapper.v" >> "$out/netlist.v"
else
  netlist=$GATE_NETLIST
  if [[ -z $netlist ]]; then
    mkdir -p "$out/syn"
    synthesize "$out/syn" "" || fail "no netlist of $slice"
    netlist=$out/syn/netlist.v
  fi
  [[ -f $netlist ]] || fail "no netlist $netlist"
  figures=$(dirname "$netlist")/figures.txt
  cells=$(awk '$1 == "cells" {print $2}' "$figures" 2>/dev/null || echo 0)
  # The top keeps its own name for the top level to find
  rename_modules "$netlist" _gate | sed -E "s/^module ${slice}_gate([ (])/module ${slice}\\1/" \
    > "$out/netlist.v"
  # The management address width is a parameter of the top level, which the
  # netlist keeps as a plain declaration at the value it was built for.
  if [[ $slice == gsw_ctrl ]]; then
    awk '
      { print }
      /^module gsw_ctrl[ (]/ { header = 1 }
      header && /\);[[:space:]]*$/ { print "  parameter AXI_ADDR_W = 16;"; header = 0 }
    ' "$out/netlist.v" > "$out/netlist.tmp" && mv "$out/netlist.tmp" "$out/netlist.v"
  fi
fi

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# The testbench list with the top level opened up: the slice's sources give
# way to its netlist and the macro models, its packages stay for the rest,
# and the property binds into RTL modules are left out. GSW_GATE_NETLIST
# tells the testbench that names inside a slice may be gone.
{
  echo "+define+GSW_GATE_NETLIST"
  while read -r word rest; do
    if [[ $word == "-F" && $rest == *gsw_top.f ]]; then
      echo "-F $root/rtl/gsw_pkg.f"
      for other in port core ctrl; do
        if [[ $other == "$part" ]]; then
          grep -E '_pkg\.sv$' "$root/rtl/$other/files.f" | sed "s|^|$root/rtl/$other/|"
        else
          echo "-F $root/rtl/$other/files.f"
        fi
      done
      echo "$root/rtl/gsw_top.sv"
      for model in "$cell_dir"/*RVT*.v "$cell_dir"/empty.v; do
        echo "-v $model"
      done
      echo "-F $root/dv/gate/files.f"
      echo "$root/dv/gate/gsw_gate_${part}_known.sv"
      echo "$out/netlist.v"
    elif [[ $word == -F && $rest == *formal/files.f ]]; then
      continue
    elif [[ $word == -F ]]; then
      echo "-F $root/dv/tb/$rest"
    elif [[ $word == +incdir+* ]]; then
      echo "+incdir+$(realpath -m "$root/dv/tb/${word#+incdir+}")"
    elif [[ $word == *.sv ]]; then
      realpath -m "$root/dv/tb/$word"
    else
      echo "$word $rest"
    fi
  done < "$root/dv/tb/files.f"
} > "$out/files.f"

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
status=0
(cd "$out" && poppy sim -F files.f --top tb_top --seed "$seed" -nospecify \
   --threads "$GATE_THREADS" --build-threads "$GATE_THREADS" \
   +TEST="$test") > "$out/sim.log" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))

verdict=PASS
if [[ $status != 0 ]]; then
  verdict="FAIL exit $status"
elif ! grep -q "RESULT: PASS" "$out/sim.log"; then
  verdict="FAIL no pass line"
fi
{
  printf '%-18s %s\n' gate_slice "$slice"
  printf '%-18s %s\n' gate_cells "$cells"
  printf '%-18s %s\n' gate_test "$test seed $seed from X"
  printf '%-18s %s\n' gate_verdict "$verdict"
  printf '%-18s %d\n' gate_time_s "$elapsed"
} > "$out/summary.txt"
cat "$out/summary.txt"
[[ $verdict == PASS ]]
