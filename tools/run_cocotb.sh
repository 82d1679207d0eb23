#!/usr/bin/env bash
# Run one cocotb test module on Poppy and fail unless every test passed.
# usage: tools/run_cocotb.sh TOP TEST_MODULES BUILD_DIR FILELIST [poppy options...]
# TEST_MODULES is comma separated; PYTHONPATH must reach them. COCOTB_TESTCASE and
# COCOTB_RANDOM_SEED pass through. Extra options go to `poppy sim` (for example -DNAME or -GNAME=V).
set -euo pipefail
top=$1
modules=$2
build=$3
filelist=$4
shift 4
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
rm -f "$build/results.xml"

export COCOTB_TEST_MODULES="$modules"
export COCOTB_TOPLEVEL="$top"
export COCOTB_RESULTS_FILE="$build/results.xml"
export COCOTB_REWRITE_ASSERTION_FILES="test_*.py"
export PYGPI_PYTHON_BIN
PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS
GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH="$root/dv:$root/dv/tests:${PYTHONPATH:-}"

echo "sim: $top <- $modules ($filelist)"
(cd "$root" && poppy sim -f "$root/$filelist" --top "$top" --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" "$@") > "$build/sim.log" 2>&1 || {
  echo "sim: simulator exited non-zero, see $build/sim.log"
  tail -n 30 "$build/sim.log"
  exit 1
}
grep -E "PASS|FAIL" "$build/sim.log" | grep -E "^\s+\*\*|TESTS=" | sed 's/^ *//' || true
status=0
python3 "$root/tools/cocotb_results.py" "$build/results.xml" || status=1

# A failed concurrent assertion only prints, so count the simulator's error lines
fired=$(grep -cE '^(ERROR|FATAL): ' "$build/sim.log" || true)
if [ "$fired" -gt 0 ]; then
  echo "sim: $fired assertion errors in $build/sim.log:"
  grep -E '^(ERROR|FATAL): ' "$build/sim.log" | sort | uniq -c | sort -rn | head -n 5
  status=1
fi
exit $status
