#!/usr/bin/env bash
# Place and route one unit with laypnr under OpenROAD-flow-scripts.
# usage: tools/pnr.sh UNIT TOP FILELIST OUT_DIR
# PNR_CORES sets the flow's NUM_CORES (2 by default, to share the machine). PNR_MEMORY_GB caps the
# address space of every process of the run (6 by default), so that a large layout fails alone.
set -euo pipefail
unit=$1
top=$2
filelist=$3
out=$(realpath -m "$4")
cores=${PNR_CORES:-2}
memory_gb=${PNR_MEMORY_GB:-6}
limit=(prlimit --as=$(( memory_gb * 1024 * 1024 * 1024 )))
flow_home=${FLOW_HOME:-/opt/orfs/flow}
pnr_home=$(realpath pnr)
here=$(dirname "$(realpath "$0")")
mkdir -p "$out"
start=$(date +%s)

# Clear the results of an earlier run, so that a failed run leaves no figures or netlist behind
rm -f "$out/summary.txt" "$out/6_final.v" "$out/6_final.def" "$out/flow.time"

# Stop without the router, because the flow would fall back to openroad
router=$(command -v laypnr || true)
if [[ -z $router ]]; then
  echo "pnr: laypnr not found" >&2
  exit 1
fi

# Synthesize the unit against the layout constraints
echo "pnr: $unit ($top) synthesis"
SYNTH_THREADS=$cores "${limit[@]}" "$here/synth.sh" "$top" "$filelist" "$pnr_home/mdc_unit.sdc" "$out/synth" >/dev/null
grep -E '^(Error|Note: \[FLOW-040\])' "$out/synth/synth.log" || true
if grep -q '^Error' "$out/synth/synth.log" || [[ ! -s "$out/synth/$top.v" ]]; then
  echo "pnr: $unit synthesis failed" >&2
  exit 1
fi

# Run the stock flow from the netlist to the final report, with laypnr as openroad
# Give make the netlist as made, so that it never starts Yosys, and keep the calling make's
# flags from it, because the flow's steps must run in order.
echo "pnr: $unit place and route on $cores cores within ${memory_gb} GB"
rm -rf "$out/flow"
flow=("${limit[@]}" /usr/bin/time -f "peak_memory_mb %M" -o "$out/flow.time" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$flow_home/Makefile" DESIGN_CONFIG="$pnr_home/config.mk" WORK_HOME="$out/flow"
  OPENROAD_EXE="$router" NUM_CORES="$cores"
  MDC_UNIT="$unit" MDC_TOP="$top" MDC_NETLIST="$out/synth/$top.v" MDC_PNR_HOME="$pnr_home")
results="$out/flow/results/asap7/$unit/base"
mkdir -p "$results"
cp "$out/synth/$top.v" "$results/1_2_yosys.v"
cp "$pnr_home/mdc_unit.sdc" "$results/1_2_yosys.sdc"
if ! "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" > "$out/flow.log" 2>&1; then
  tail -20 "$out/flow.log"
  echo "pnr: $unit flow failed, see $out/flow.log" >&2
  exit 1
fi

# Keep the routed netlist beside the summary
cp "$results/6_final.def" "$results/6_final.v" "$out/"
cp "$out/flow/reports/asap7/$unit/base/unit_summary.txt" "$out/summary.txt"
echo "runtime_s $(( $(date +%s) - start ))" >> "$out/summary.txt"
awk '{print $1, int($2 / 1024)}' "$out/flow.time" >> "$out/summary.txt"
echo "pnr: $unit done"
cat "$out/summary.txt"
