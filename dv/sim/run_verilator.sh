#!/usr/bin/env bash
# Runs one cocotb test module under Verilator with line, branch and user
# (cover point) coverage and checks its results file. Coverage goes to
# BUILD_DIR/coverage.dat.
# usage: run_verilator.sh BUILD_DIR TOPLEVEL TEST_MODULE FILELIST [plusargs]
# env: SEED (default 1), TESTCASE (optional filter), SIM_TIMEOUT seconds,
#      VERILATOR_JOBS (C++ build jobs, default 2), VERILATOR_MODEL (the obj
#      folder of an earlier build of the same toplevel and filelist, reused),
#      VERILATOR_BUILD_ONLY (1: build BUILD_DIR/obj and stop; verilate or
#      compile: only that step of the build, then stop),
#      VERILATOR_RAND_RESET (start values: 0 zero, the default, 2 random)
set -euo pipefail

build=$1
top=$2
module=$3
flist=$4
shift 4

root=$(cd "$(dirname "$0")/../.." && pwd)
seed=${SEED:-1}
mkdir -p "$build"
build=$(cd "$build" && pwd)
libdir=$(python3 -m cocotb_tools.config --lib-dir)
main_cpp=$(python3 -m cocotb_tools.config --share)/lib/verilator/verilator.cpp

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
rm -f "$COCOTB_RESULTS_FILE" "$build/coverage.dat"

# Build, unless a model is given.
rc=0
step=${VERILATOR_BUILD_ONLY:-}
model=${VERILATOR_MODEL:-$build/obj}
log=$build/build.log
if [ "$step" = compile ]; then
  log=$build/compile.log
fi
if [ -z "${VERILATOR_MODEL:-}" ]; then
  (
    cd "$build"
    if [ "$step" != compile ]; then
      rm -rf obj

      # Only what the tests read is public, so that Verilator optimizes the
      # rest: the ports of the toplevel here, the harness signals and the
      # package parameters in verilator_public.vlt.
      {
        echo '`verilator_config'
        for suffix in _i _ni _o; do
          echo "public_flat_rw -module \"$top\" -var \"*$suffix\""
        done
      } >public_top.vlt

      # Generated functions are cut at 2,000 statements. The alias analysis
      # of the C++ compiler grows faster than the length of a function, and
      # the top-level model otherwise has functions of up to 18,000 lines.
      verilator -cc --exe -Mdir obj --top-module "$top" --prefix Vtop -o Vtop \
        --vpi --timescale 1ns/1ps \
        --output-split-cfuncs 2000 \
        --assert --coverage-line --coverage-user \
        --x-assign unique --x-initial unique \
        -Wno-fatal -Wno-lint -Wno-style \
        -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
        -I"$root/rtl/common" public_top.vlt "$root/dv/sim/verilator_public.vlt" \
        -F "$root/$flist" "$main_cpp"
    fi &&
      if [ "$step" != verilate ]; then
        # -O1 compiles the top-level model in about half the CPU time of
        # Verilator's default -Os, and its runs are no slower (coverage.py
        # builds with the same setting).
        make -s -C obj -j "${VERILATOR_JOBS:-2}" -f Vtop.mk OPT_FAST=-O1
      fi
  ) >"$log" 2>&1 || rc=$?
  if [ "$rc" -ne 0 ]; then
    tail -n 20 "$log"
    echo "FAIL: Verilator build of $top exited $rc, see $log"
    exit 1
  fi
fi
if [ "$step" = verilate ]; then
  exit 0
fi
if [ ! -x "$model/Vtop" ]; then
  echo "FAIL: no Verilator model at $model/Vtop"
  exit 1
fi
if [ -n "$step" ]; then
  exit 0
fi

# Run. Registers start at zero by default. From random start values the
# model takes a clock edge at time 0, before the testbench can assert the
# reset, and assertions then fire on that random state. The simulator runs
# of the test suite keep the random start.
(
  cd "$build"
  timeout "${SIM_TIMEOUT:-1800}" "$model/Vtop" \
    +verilator+seed+"$seed" +verilator+rand+reset+"${VERILATOR_RAND_RESET:-0}" \
    +verilator+error+limit+100 \
    +verilator+coverage+file+"$build/coverage.dat" \
    "$@"
) >"$build/sim.log" 2>&1 || rc=$?

python3 "$root/dv/sim/check_results.py" \
  --results "$COCOTB_RESULTS_FILE" \
  --log "$build/sim.log" \
  --sim-exit "$rc" \
  --known "$root/dv/known_failures.txt" \
  --modules "$module"

if [ ! -s "$build/coverage.dat" ]; then
  echo "FAIL: no coverage data in $build/coverage.dat"
  exit 1
fi
