#!/usr/bin/env bash
# ============================================================================
# sim_run.sh : compile and run one test in the simulator
# ============================================================================
# usage: sim_run.sh FILELIST TOP SEED INIT [PLUSARGS...]
#   INIT is x (four-state start) or random (random start state of the DUT)
set -euo pipefail

filelist=$1
top=$2
seed=$3
init=$4
shift 4

options=(sim -F "$filelist" --top "$top" --seed "$seed")
if [[ $init == random ]]; then
  options+=(--two-state="random:$seed" --two-state-scope "$top.u_dut")
fi

exec poppy "${options[@]}" "$@"
