#!/usr/bin/env bash
# Unit sources for layout
# usage: pnr/prepare.sh UNIT OUT_DIR
# Writes OUT_DIR/top and OUT_DIR/files.f, the top module and file list of the layout.
set -euo pipefail
unit=$1
out=$2
read -r -a entry < <(awk -v unit="$unit" '$1 == unit' pnr/units.txt)
if [[ ${#entry[@]} -ne 2 ]]; then
  echo "prepare: no unit $unit in pnr/units.txt" >&2
  exit 1
fi
mkdir -p "$out"
echo "${entry[1]}" > "$out/top"
cp rtl/mdc.f "$out/files.f"
echo "prepare: $unit at full size from rtl/mdc.f"
