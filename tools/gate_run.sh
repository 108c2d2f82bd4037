#!/usr/bin/env bash
# ============================================================================
# gate_run.sh : top-level test with a synthesized slice
# ============================================================================
# usage: gate_run.sh OUTDIR [TEST SEED]
# The control slice is synthesized, its netlist takes the place of its RTL in
# the top level, and the test runs in four states from X. A checker bound to
# the netlist fails the run if a control output is unknown after reset.
set -euo pipefail

out=$1
test=${2:-smoke}
seed=${3:-1}

root=$(realpath "$(dirname "$0")/..")
slice=gsw_ctrl

: "${FLOW_HOME:?}"
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

mkdir -p "$out"
out=$(realpath "$out")
rm -f "$out/summary.txt" "$out/sim.log" "$out/files.f"
start=$(date +%s)

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
# The slice is built as make synth builds it. The timing verdict of that run
# is not judged here.
SYNTH_THREADS=${PNR_CORES:-3} "$root/tools/synth_run.sh" "$root/rtl/$slice.f" "$slice" "$root/syn/gsw.sdc" \
  "$out/syn" > "$out/synth.out" 2>&1 || true
if [[ ! -f $out/syn/netlist.v ]]; then
  printf '%-18s %s\n' gate_test "FAIL no netlist of $slice" | tee "$out/summary.txt"
  exit 1
fi

# The top level sets the width of the management address by a parameter,
# which the netlist keeps as a plain declaration at the value it was built
# for.
awk -v slice="$slice" '
  { print }
  $0 ~ "^module " slice "\\(" { header = 1 }
  header && /\);[[:space:]]*$/ {
    print "  parameter AXI_ADDR_W = 16;"
    header = 0
  }' "$out/syn/netlist.v" > "$out/netlist.v"

# ----------------------------------------------------------------------------
# Control outputs checker
# ----------------------------------------------------------------------------
cat > "$out/gate_known.sv" <<'EOF'
// ============================================================================
// gate_known.sv : control outputs of a netlist known after reset
// ============================================================================

module gate_known #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [WIDTH-1:0] control_i
);

  control_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  !$isunknown(control_i))
    else $error("%m: control output unknown after reset: %b", control_i);

endmodule

bind gsw_ctrl gate_known #(
  .WIDTH($bits({s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o, s_axi_arready_o,
                s_axi_rvalid_o, slot_power_en_o, slot_attn_ind_o, slot_power_ind_o,
                route_o, port_cfg_o, int_rx_ready_o, arb_cfg_o, port_contained_o}))
) u_gate_known (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .control_i({s_axi_awready_o, s_axi_wready_o, s_axi_bvalid_o, s_axi_arready_o,
              s_axi_rvalid_o, slot_power_en_o, slot_attn_ind_o, slot_power_ind_o,
              route_o, port_cfg_o, int_rx_ready_o, arb_cfg_o, port_contained_o})
);
EOF

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# The testbench list with the top level opened up: the slice's own sources
# give way to its netlist, and its package stays for the other slices.
{
  while read -r word rest; do
    if [[ $word == "-F" && $rest == *gsw_top.f ]]; then
      echo "-F $root/rtl/gsw_pkg.f"
      echo "-F $root/rtl/port/files.f"
      echo "-F $root/rtl/core/files.f"
      echo "$root/rtl/ctrl/gsw_ctrl_pkg.sv"
      echo "$root/rtl/gsw_top.sv"
      for model in "$cell_dir"/*RVT*.v "$cell_dir"/empty.v; do
        echo "-v $model"
      done
      echo "$out/netlist.v"
      echo "$out/gate_known.sv"
    elif [[ $word == -F || $word == +incdir+* || $word == *.sv ]]; then
      if [[ $word == -F ]]; then
        echo "-F $root/dv/tb/$rest"
      elif [[ $word == +incdir+* ]]; then
        echo "+incdir+$(realpath -m "$root/dv/tb/${word#+incdir+}")"
      else
        echo "$(realpath -m "$root/dv/tb/$word")"
      fi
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
   --threads "${PNR_CORES:-3}" \
   +TEST="$test") > "$out/sim.log" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))

verdict=PASS
if [[ $status != 0 ]]; then
  verdict="FAIL exit $status"
fi
cells=$(awk '$1 == "cells" {print $2}' "$out/syn/figures.txt" 2>/dev/null || true)
{
  printf '%-18s %s\n' gate_slice "$slice"
  printf '%-18s %s\n' gate_cells "${cells:-unknown}"
  printf '%-18s %s\n' gate_test "$test seed $seed from X"
  printf '%-18s %s\n' gate_verdict "$verdict"
  printf '%-18s %d\n' gate_time_s "$elapsed"
} > "$out/summary.txt"
cat "$out/summary.txt"
[[ $verdict == PASS ]]
