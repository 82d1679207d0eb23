#!/usr/bin/env bash
# Equivalence of a unit netlist and its RTL
# usage: tools/equiv.sh --top T --out DIR [--files LIST] [--netlist FILE] [--param NAME=VALUE].. [--box MODULE]..
#   [--reset NAME=VALUE]
# The unit is synthesized here, and a given netlist takes the place of the result. LIST is rtl/mdc.f
# unless given, with paths from the project root. EQUIV_WALL_S and EQUIV_THREADS set the budget.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
here=$(cd "$(dirname "$0")" && pwd)
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
wall=${EQUIV_WALL_S:-3600}
threads=${EQUIV_THREADS:-2}
top=
out=
netlist=
files=rtl/mdc.f
params=()
boxes=()
reset=
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) top=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --files) files=$2; shift 2 ;;
    --param) params+=(-G "$2"); shift 2 ;;
    --box) boxes+=(--blackbox "$2"); shift 2 ;;
    --reset) reset=$2; shift 2 ;;
    *) echo "equiv: unknown option $1" >&2; exit 5 ;;
  esac
done
if [[ -z $top || -z $out ]]; then
  echo "equiv: --top and --out are required" >&2
  exit 5
fi

if [[ -n $netlist ]]; then
  netlist=$(realpath -m "$netlist")
fi

# Gather the inputs one folder below the run folder, which the checker needs
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
result=$out/result.txt
name=$(basename "$out")

cell_libs=()
for cell_lib in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=("$lib_dir/asap7sc7p5t_$cell_lib")
done
lib_flags=()
for lib in "${cell_libs[@]}"; do
  lib_flags+=(--lib "$lib")
done
lib_flags+=(--lib "$lib_dir/fakeram7_64x256.lib" --lib "$lib_dir/fakeregfile_64x64.lib")

sources=(-f "$files" --blackbox fakeram7_64x256 "$platform/verilog/fakeram7_64x256.sv"
  --blackbox fakeregfile_64x64 "$root/rtl/models/fakeregfile_64x64.sv" "${boxes[@]}")
by_params=()
if [[ ${#boxes[@]} -gt 0 ]]; then
  by_params=(--boxes-by-parameters)
fi

fail() {
  echo "$name $top FAIL $1" > "$result"
  echo "equiv: $name FAIL: $1"
  exit 1
}

cd "$root"

# Synthesize the unit with its stages. A given netlist replaces the result, and the stages
# of this run then only guide the search.
echo "equiv: synthesizing $top ${params[*]}"
gatesyn --top "$top" "${lib_flags[@]}" --threads "$threads" --period 1666 \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity "${params[@]}" "${by_params[@]}" --stages "$out/in/stages" -o "$out/in/net.v" \
  "${sources[@]}" > "$out/synth.log" 2>&1 || fail "synthesis exited non-zero, see $out/synth.log"
grep -E '\[FLOW-040\]' "$out/synth.log" | sed 's/^/equiv: /' || true
cells=$(grep -oE '\[FLOW-040\] [0-9]+ cells' "$out/synth.log" | grep -oE '[0-9]+ cells' || true)
if [[ -n $netlist ]]; then
  echo "equiv: taking $netlist"
  [[ -f $netlist ]] || fail "no netlist at $netlist"
  cp "$(readlink -f "$netlist")" "$out/in/net.v"
  cells="$(grep -cE '^\s*(\S+_ASAP7_75t_R|fakeram7_\S+) ' "$out/in/net.v") cells"
fi

# Guide the proof by the stages of the layout's own synthesis instead. The router starts from a
# netlist made against the unit constraints, not from the one above, and the queue's routed proof had
# no verdict without them. They are used only where this run makes that netlist again exactly.
# eqcheck 0.14.0 takes one hints.lec for each middle netlist name, and both folders name the same
# ones, so with both it refused the second file and used no hint file at all, but only the ladder.
stage_dir=in/stages
layout_netlist=
if [[ -n $netlist ]]; then
  layout_netlist=$(dirname "$netlist")/synth/$top.v
fi
if [[ -f $layout_netlist ]]; then
  layout_sdc=$(ls "$(dirname "$netlist")"/flow/results/asap7/*/base/1_2_yosys.sdc 2>/dev/null | head -n 1 || true)
  layout_sdc=${layout_sdc:-$root/pnr/mdc_unit.sdc}
  echo "equiv: synthesizing $top again against $layout_sdc"
  gatesyn --top "$top" "${lib_flags[@]}" --threads "$threads" --sdc "$layout_sdc" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --same-polarity "${params[@]}" "${by_params[@]}" --stages "$out/in/layout_stages" -o "$out/layout.v" \
    "${sources[@]}" > "$out/layout_synth.log" 2>&1 || true
  if [[ -s $out/layout.v ]] && cmp -s "$out/layout.v" "$layout_netlist"; then
    echo "equiv: guided by the stages of the layout's synthesis"
    stage_dir=in/layout_stages
  else
    echo "equiv: the layout's synthesis was not made again exactly, so its stages are left out"
    rm -rf "$out/in/layout_stages"
  fi
fi

# Write the reference from the RTL at the same parameters
echo "equiv: writing the reference of $top"
gatesyn ref --top "$top" --lib "${cell_libs[0]}" "${params[@]}" "${by_params[@]}" \
  --findings "$out/in/ref.findings" -o "$out/in/ref.v" "${sources[@]}" > "$out/ref.log" 2>&1 \
  || fail "reference not written, see $out/ref.log"

# Let an x of the reference take any value only where the findings name one
golden_x=free
kinds=$(awk '{print $1}' "$out/in/ref.findings" | sort -u | tr '\n' ' ')
for kind in $kinds; do
  case $kind in
    wire | memory | module | file | box | init | timing | checks | library) ;;
    x | undriven | full_case | parallel_case) golden_x=dont_care ;;
    *) fail "reference finding of kind $kind, see $out/in/ref.findings" ;;
  esac
done

# Give the stages the black boxes of the reference
# The checker reads each stage alone and leaves out a stage that instantiates a box it cannot find,
# so without this every unit with a RAM macro was proved with no stages at all. Only the stages
# that guide the proof are given them, because the sub-channel's are over 400 MiB packed.
stages=("$out/$stage_dir"/*.v)
python3 "$here/stage_boxes.py" "$out/in/ref.v.boxes" "${stages[@]}" || fail "black boxes not added to the stages"

# Write the job
libs_yaml=$(printf "'%s', " "${cell_libs[@]}")
reset_yaml=
if [[ -n $reset ]]; then
  reset_yaml="reset: {${reset%%=*}: ${reset#*=}}"$'\n'"reset_cycles: 1"
fi
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs_yaml%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['$stage_dir']
$reset_yaml
threads: $threads
budget_wall_s: $wall
budget_rss_gb: 8
report_json: report.json
log_file: eqcheck.log
JOB

# Prove; only exit 0 passes
echo "equiv: proving $top (golden_x $golden_x, budget ${wall} s)"
start=$(date +%s)
status=0
(cd "$out" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -m1 -o 'Verdict: .*' "$out/run.log" "$out/eqcheck.log" 2>/dev/null | head -n 1 | cut -d: -f2- || true)
echo "equiv: exit $status after ${seconds} s:${verdict:- no verdict}"
grep -m1 'ladder left out' "$out/run.log" | cut -c1-160 | sed 's/^/equiv: stages not read: /' || true
python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get("hints", ""))' "$out/report.json" 2>/dev/null \
  | cut -c1-200 | sed -n 's/^./equiv: hints: &/p' || true
if [[ $status -ne 0 ]]; then
  tail -n 20 "$out/run.log"
  fail "exit $status after ${seconds} s"
fi
echo "$name $top PASS ${seconds} s golden_x=$golden_x ${cells:-}" > "$result"
