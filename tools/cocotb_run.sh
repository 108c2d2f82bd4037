#!/usr/bin/env bash
# ============================================================================
# cocotb_run.sh : run one cocotb test module in the simulator
# ============================================================================
# usage: cocotb_run.sh FILELIST TOP SEED MODULE NAME
#   COCOTB_VENV names the virtual environment that holds cocotb and its
#   extensions. The verdict line is taken from cocotb's results file, because
#   the simulator exits cleanly whether or not a test failed.
set -euo pipefail

filelist=$(realpath "$1")
top=$2
seed=$3
module=$4
name=$5
venv=${COCOTB_VENV:?}

python=$venv/bin/python
[[ -x $python ]] || { echo "no cocotb environment at $venv"; echo "RESULT: FAIL $name"; exit 1; }
config="$python -m cocotb_tools.config"

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RANDOM_SEED=$seed
export COCOTB_RESULTS_FILE=$PWD/$name.results.xml
export PYGPI_PYTHON_BIN=$($config --python-bin)
export GPI_USERS="$($config --libpython);$($config --pygpi-entry-point)"
export PYTHONPATH=$(dirname "$filelist")${PYTHONPATH:+:$PYTHONPATH}

rm -f "$COCOTB_RESULTS_FILE"
poppy sim -F "$filelist" --top "$top" --seed "$seed" \
  -vpi "$($config --lib-name-path vpi icarus)" || true

if [[ -s $COCOTB_RESULTS_FILE ]] && grep -q "<testcase" "$COCOTB_RESULTS_FILE" &&
   ! grep -q -E "<failure|<error" "$COCOTB_RESULTS_FILE"; then
  echo "RESULT: PASS $name"
else
  echo "RESULT: FAIL $name"
  exit 1
fi
