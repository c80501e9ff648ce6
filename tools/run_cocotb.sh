#!/usr/bin/env bash
# Runs one cocotb test module on Poppy and checks its results file.
# usage: run_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULE FILELIST [simulator args]
# env: SEED (default 1), TESTCASE (optional filter), SIM_TIMEOUT seconds
set -euo pipefail

build=$1
top=$2
module=$3
flist=$4
shift 4

root=$(cd "$(dirname "$0")/.." && pwd)
seed=${SEED:-1}
mkdir -p "$build"
build=$(cd "$build" && pwd)

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$root/dv:$root/dv/tests/unit:$root/dv/tests/top${PYTHONPATH:+:$PYTHONPATH}
# A filter left in the calling shell would run part of the module and pass.
unset COCOTB_TESTCASE COCOTB_TEST_FILTER
if [ -n "${TESTCASE:-}" ]; then
  export COCOTB_TEST_FILTER=$TESTCASE
fi
rm -f "$COCOTB_RESULTS_FILE"

rc=0
(
  cd "$build"
  timeout "${SIM_TIMEOUT:-1800}" poppy sim \
    --timescale 1ns/1ps \
    -vpi "$(cocotb-config --lib-name-path vpi icarus)" \
    -I "$root/rtl/common" \
    -F "$root/$flist" \
    --top "$top" \
    --seed "$seed" \
    -initreg "random:$seed" \
    "$@"
) >"$build/sim.log" 2>&1 || rc=$?

python3 "$root/dv/sim/check_results.py" \
  --results "$COCOTB_RESULTS_FILE" \
  --log "$build/sim.log" \
  --sim-exit "$rc" \
  --known "$root/dv/known_failures.txt" \
  --modules "$module"
