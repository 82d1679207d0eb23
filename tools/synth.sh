#!/usr/bin/env bash
# Synthesize a design unit with gatesyn for the ASAP7 slow corner and report timing and area.
# usage: tools/synth.sh TOP FILELIST SDC OUT_DIR
# SYNTH_THREADS limits the worker threads on a shared machine (default: every core).
# SYNTH_UNITS=1 keeps every module, optimised across its borders, and prints cells and area per unit.
# SYNTH_CLOCK_CHECK=1 fails the run unless the FLOW-040 note says that the clock is met.
set -euo pipefail
top=$1
filelist=$2
sdc=$3
out=$4
threads=${SYNTH_THREADS:-$(nproc)}
units=${SYNTH_UNITS:-0}
clock_check=${SYNTH_CLOCK_CHECK:-0}
mkdir -p "$out"

echo "synth: $top from $filelist at the slow corner on $threads threads"
/usr/bin/time -v -o "$out/time.txt" gatesyn "$(dirname "$0")/synth.tcl" "$top" "$filelist" "$sdc" "$out" \
  "$threads" "$units" 2>&1 | tee "$out/synth.log"
grep -E 'Elapsed|Maximum resident' "$out/time.txt" | sed 's/^[[:space:]]*/synth: /'
echo "synth: latest paths in $out/synth_estimate.txt"

if [[ $units == 1 ]]; then
  python3 "$(dirname "$0")/area_table.py" "$out/$top.stat" | tee "$out/area.txt"
fi

# Judge the clock from the estimate's note, and fail on a miss or on no note at all
if [[ $clock_check == 1 ]]; then
  note=$(grep -E '^Note: \[FLOW-040\]' "$out/synth.log" || true)
  if [[ -z $note ]]; then
    echo "synth: FAIL, no FLOW-040 note in $out/synth.log" >&2
    exit 1
  elif [[ $note == *"is met with"* ]]; then
    echo "synth: clock met"
  else
    echo "synth: FAIL, clock missed: $note" >&2
    exit 1
  fi
fi
