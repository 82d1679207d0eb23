#!/usr/bin/env bash
# Gate-level simulation of a netlist with the ASAP7 cell models
# usage: tools/gate_sim.sh --out DIR --netlist FILE --top T [--test MODULES] [--plusarg WORD].. SOURCES..
# SOURCES are the testbench files, read ahead of the netlist. With --test the cocotb modules run on
# top T through run_cocotb.sh; without it T is a self-checking testbench that must print a PASS line.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
out=
netlist=
top=
tests=
plusargs=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --out) out=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --test) tests=$2; shift 2 ;;
    --plusarg) plusargs+=("+$2"); shift 2 ;;
    *) break ;;
  esac
done
if [[ -z $out || -z $netlist || -z $top ]]; then
  echo "gates: --out, --netlist and --top are required" >&2
  exit 1
fi
if [[ ! -s $netlist ]]; then
  echo "gates: no netlist at $netlist (run synthesis first)" >&2
  exit 1
fi

# List the testbench, the netlist and the cell models
mkdir -p "$out"
list=$out/netlist.f
printf '%s\n' "$@" "$netlist" "$cells"/*RVT*.v "$cells/empty.v" > "$list"
echo "gates: $top on $netlist"

# Run the cocotb modules, which read their own results
if [[ -n $tests ]]; then
  exec "$root/tools/run_cocotb.sh" "$top" "$tests" "$out" "$list" -nospecify "${plusargs[@]}"
fi

# Run the self-checking testbench
start=$(date +%s)
status=0
poppy sim -f "$list" --top "$top" --timescale 1ns/1ps -nospecify "${plusargs[@]}" > "$out/sim.log" 2>&1 || status=$?
grep -E "^[a-z_]+: " "$out/sim.log" || true
grep -E '^(ERROR|FATAL)' "$out/sim.log" | head -n 20 || true
echo "gates: simulator exit $status after $(( $(date +%s) - start )) s"
if [[ $status -ne 0 ]] || ! grep -qE '^[a-z_]+: PASS$' "$out/sim.log"; then
  echo "gates: $top FAIL, see $out/sim.log"
  exit 1
fi
echo "gates: $top PASS"
