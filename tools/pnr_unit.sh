#!/usr/bin/env bash
# Layout of one design unit: gatesyn at the slow corner, then laypnr under the
# stock OpenROAD-flow-scripts with syn/config.mk.
# usage: tools/pnr_unit.sh UNIT BUILD_DIR [THREADS]
set -euo pipefail

unit=$1
build=$(realpath -m "$2")
threads=${3:-4}
root=$(cd "$(dirname "$0")/.." && pwd)

: "${FLOW_HOME:?FLOW_HOME is not set}"
for tool in gatesyn laypnr yosys; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done

work=$build/pnr/$unit
synth=$work/synth
final=$work/final
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
rm -rf "$work"
mkdir -p "$synth" "$final"
start=$(date +%s)

# SOURCES AS READ
# The time and checksum of every RTL file, so a later edit can be told apart.
(cd "$root" && find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' | sort \
  | xargs stat -c '%y %n' ) > "$synth/rtl_times.txt"
(cd "$root" && find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' | sort \
  | xargs sha256sum ) > "$synth/rtl_sha256.txt"

# SYNTHESIS
# Standard cells first, since the first library sets the time unit, then the
# macro. Registers keep their polarity and the stages guide eqcheck.
libs=()
for name in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
            OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
            SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$name")
done
libs+=(--lib "$lib_dir/fakeram7_64x256.lib")

synth_cmd=(gatesyn --top "$unit" "${libs[@]}" --threads "$threads"
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
  --sdc "$root/syn/vy_l1t.sdc" --same-polarity --stages "$synth/stages"
  --stat "$synth/cells.rpt"
  -I "$root/rtl/common" -D VY_ASAP7_MACROS=1 -F "$root/rtl/vy_l1t.f"
  -o "$synth/$unit.v")
printf '%q ' "${synth_cmd[@]}" > "$synth/command.txt"
echo >> "$synth/command.txt"
if ! "${synth_cmd[@]}" > "$synth/run.log" 2>&1; then
  tail -n 40 "$synth/run.log"
  echo "FAIL: synthesis of $unit"
  exit 1
fi
synth_end=$(date +%s)

# LAYOUT
# The first call copies the netlist in; later calls are told that the copy is
# current, or the flow would run every stage again.
results=$work/results/asap7/$unit/base
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$unit" WORK_HOME="$work" FLOW_HOME="$FLOW_HOME"
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads")
if ! "${flow[@]}" do-yosys > "$work/flow.log" 2>&1 \
   || ! "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >> "$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "FAIL: layout of $unit"
  exit 1
fi
end=$(date +%s)

# OUTPUTS FOR THE EQUIVALENCE CHECK
cp "$results/6_final.v" "$final/$unit.v"
cp -r "$synth/stages" "$final/stages"
cp "$synth/$unit.v" "$final/${unit}_synth.v"
cp "$synth/command.txt" "$synth/rtl_sha256.txt" "$final/"
cp "$work/reports/asap7/$unit/base/layout_summary.rpt" "$work/layout_summary.rpt"
{
  echo "unit $unit"
  echo "synthesis_s $((synth_end - start))"
  echo "layout_s $((end - synth_end))"
  cat "$work/layout_summary.rpt"
} > "$work/DONE"
echo "$unit: synthesis $((synth_end - start)) s, layout $((end - synth_end)) s"
