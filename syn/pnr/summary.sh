#!/usr/bin/env bash
# ============================================================================
# summary.sh : table of the layout figures of every unit
# ============================================================================
# usage: summary.sh BUILDDIR GATEDIR UNIT...
set -uo pipefail

build=$1
gate=$2
shift 2

# Figure of one unit, or a dash where its step did not write it
figure() {
  local value
  value=$(awk -v key="$2" '$1 == key {$1 = ""; sub(/^ /, ""); print; exit}' \
            "$build/$1/summary.txt" "$build/$1/eq/verdict.txt" 2>/dev/null)
  echo "${value:--}"
}

status=0
{
  printf '%-16s %7s %7s %6s %9s %8s %8s %8s %8s %8s %8s %5s %8s %6s %-12s %6s\n' \
    unit synth pnr hold area_um2 setup_WC tns_WC hold_WC setup_BC hold_BC nets \
    drc unrouted layout equivalence time_s
  for unit in "$@"; do
    layout=$(figure "$unit" layout_verdict)
    equivalence=$(figure "$unit" equivalence)
    synth_time=$(figure "$unit" synth_time_s)
    layout_time=$(figure "$unit" layout_time_s)
    eq_time=$(figure "$unit" equivalence_time_s)
    total=$(awk -v a="$synth_time" -v b="$layout_time" -v c="$eq_time" \
              'BEGIN {print a + b + c}')
    printf '%-16s %7s %7s %6s %9s %8s %8s %8s %8s %8s %8s %5s %8s %6s %-12s %6s\n' \
      "$unit" "$(figure "$unit" synth_cells)" "$(figure "$unit" pnr_cells)" \
      "$(figure "$unit" hold_buffers)" "$(figure "$unit" pnr_area_um2)" \
      "$(figure "$unit" setup_wns_ps_WC)" "$(figure "$unit" setup_tns_ps_WC)" \
      "$(figure "$unit" hold_wns_ps_WC)" "$(figure "$unit" setup_wns_ps_BC)" \
      "$(figure "$unit" hold_wns_ps_BC)" "$(figure "$unit" nets_routed)" \
      "$(figure "$unit" route_drc)" "$(figure "$unit" nets_unrouted)" \
      "${layout%% *}" "${equivalence%% *}" "$total"
    if [[ $layout != PASS || $equivalence != PASS ]]; then
      status=1
    fi
  done
  echo
  for unit in "$@"; do
    parameters=$(figure "$unit" parameters)
    if [[ $parameters != default && $parameters != - ]]; then
      printf 'reduced size: %s %s\n' "$unit" "$parameters"
    fi
  done
  echo
  for slice in gsw_port gsw_core gsw_ctrl; do
    if [[ -f $gate/$slice/summary.txt ]]; then
      cat "$gate/$slice/summary.txt"
      grep -q '^gate_verdict *PASS' "$gate/$slice/summary.txt" || status=1
    else
      printf '%-18s %s\n' gate_slice "$slice"
      printf '%-18s %s\n' gate_verdict "FAIL not run"
      status=1
    fi
  done
  echo
  if [[ $status == 0 ]]; then
    echo "pnr PASS"
  else
    echo "pnr FAIL"
  fi
} > "$build/summary.txt"

cat "$build/summary.txt"
exit $status
