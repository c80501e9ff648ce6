#!/usr/bin/env bash
# Gate-level runs of the synthesized top on Poppy with the ASAP7 cell models
# (functional, no timing) and the macro models.
# usage: run_gls.sh e2e|xstart NETLIST BUILD_DIR
#   e2e     the cocotb test of dv/tests/gls on the top harness, from random
#           register state as the RTL suite
#   xstart  the X-start harness, four-state from unknown flops and macros
set -euo pipefail

mode=$1
netlist=$(realpath "$2")
build=$(realpath -m "$3")
root=$(cd "$(dirname "$0")/.." && pwd)

: "${FLOW_HOME:?FLOW_HOME is not set}"
command -v poppy >/dev/null || { echo "FAIL: poppy not found"; exit 1; }
[ -s "$netlist" ] || { echo "FAIL: no netlist $netlist"; exit 1; }

cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=()
for name in AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SEQ_RVT_TT_220101 SIMPLE_RVT_TT_201020; do
  [ -f "$cells/asap7sc7p5t_$name.v" ] || { echo "FAIL: missing cell model $name"; exit 1; }
  models+=("$cells/asap7sc7p5t_$name.v")
done
models+=("$cells/empty.v")

mkdir -p "$build"
free -m | awk 'NR == 2 { printf "memory available before the run: %d MB\n", $7 }'
echo "netlist $netlist ($(stat -c '%y' "$netlist" | cut -c 1-19), sha256 $(sha256sum "$netlist" | cut -c 1-12))"
start=$(date +%s)

case $mode in
  e2e)
    export PYTHONPATH=$root/dv/tests/gls${PYTHONPATH:+:$PYTHONPATH}
    export SEED=${SEED:-1}
    export SIM_TIMEOUT=${SIM_TIMEOUT:-9000}
    rc=0
    # Under VPI the netlist takes about half a second a clock (1,953 clocks
    # in 987 s) with only the harness scope public. A fully public netlist
    # runs about twice as slow.
    "$root/tools/run_cocotb.sh" "$build" vy_tb_top test_gls_top dv/tests/gls/files.f \
      --public-depth 1 -nospecify "${models[@]}" "$netlist" || rc=$?
    echo "gate-level test: exit $rc after $(( $(date +%s) - start )) s (log $build/sim.log)"
    exit $rc
    ;;
  xstart)
    rc=0
    (
      cd "$build"
      timeout "${SIM_TIMEOUT:-1800}" poppy sim --timescale 1ns/1ps -nospecify \
        -I "$root/rtl/common" "${models[@]}" -F "$root/dv/tests/gls/files_xstart.f" "$netlist" \
        --top vy_tb_xstart
    ) > "$build/sim.log" 2>&1 || rc=$?
    grep "^X-START\|^ERROR" "$build/sim.log" | head -n 30 || true
    seconds=$(( $(date +%s) - start ))
    if [ "$rc" -ne 0 ] || ! grep -q "^X-START PASS" "$build/sim.log"; then
      echo "FAIL: X start, simulator exit $rc after $seconds s (log $build/sim.log)"
      exit 1
    fi
    echo "PASS: X start after $seconds s"
    ;;
  *)
    echo "usage: run_gls.sh e2e|xstart NETLIST BUILD_DIR"
    exit 2
    ;;
esac
