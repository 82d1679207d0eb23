#!/usr/bin/env bash
# Synthesize a design unit with gatesyn for the ASAP7 slow corner and report timing and area.
# usage: tools/synth.sh TOP FILELIST SDC OUT_DIR
# SYNTH_THREADS limits the worker threads on a shared machine (default: every core).
# SYNTH_UNITS=1 keeps every module, optimised across its borders, and prints cells and area per unit.
set -euo pipefail
top=$1
filelist=$2
sdc=$3
out=$4
threads=${SYNTH_THREADS:-$(nproc)}
lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
mkdir -p "$out"

libs=()
for cell_lib in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$cell_lib")
done
libs+=(--lib "$lib_dir/fakeram7_64x256.lib" --lib "$lib_dir/fakeregfile_64x64.lib")

units=()
if [[ ${SYNTH_UNITS:-0} == 1 ]]; then
  units=(--hierarchical --across --stat "$out/$top.stat")
fi

echo "synth: $top from $filelist at the slow corner on $threads threads"
gatesyn --top "$top" "${libs[@]}" --threads "$threads" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity -o "$out/$top.v" "${units[@]}" \
  -f "$filelist" --blackbox fakeram7_64x256 --blackbox fakeregfile_64x64 \
  "${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/fakeram7_64x256.sv" \
  "$(dirname "$0")/../rtl/models/fakeregfile_64x64.sv" 2>&1 | tee "$out/synth.log"

if [[ ${SYNTH_UNITS:-0} == 1 ]]; then
  python3 "$(dirname "$0")/area_table.py" "$out/$top.stat" | tee "$out/area.txt"
fi
