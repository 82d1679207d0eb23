#!/usr/bin/env bash
# Unit sources for layout
# usage: pnr/prepare.sh UNIT OUT_DIR
# Writes OUT_DIR/top and OUT_DIR/files.f. A unit with reduced sizes gets copies of the named
# RTL files with those localparams changed, and its file list points to the copies.
set -euo pipefail
unit=$1
out=$2
read -r -a entry < <(awk -v unit="$unit" '$1 == unit' pnr/units.txt)
if [[ ${#entry[@]} -lt 2 ]]; then
  echo "prepare: no unit $unit in pnr/units.txt" >&2
  exit 1
fi
mkdir -p "$out/rtl"
echo "${entry[1]}" > "$out/top"
cp rtl/mdc.f "$out/files.f"

# Apply each reduction to a copy of its file
for reduction in "${entry[@]:2}"; do
  file=${reduction%%:*}
  setting=${reduction#*:}
  name=${setting%%=*}
  value=${setting#*=}
  source_path=$(grep -m1 "/$file\$" rtl/mdc.f)
  copy="$out/rtl/$file"
  [[ -f $copy ]] || cp "$source_path" "$copy"
  if ! grep -qE "localparam int $name = [^;]+;" "$copy"; then
    echo "prepare: no localparam $name in $file" >&2
    exit 1
  fi
  sed -i -E "s/(localparam int $name = )[^;]+;/\1$value;/" "$copy"
  sed -i "s|^$source_path\$|$(realpath "$copy")|" "$out/files.f"
  echo "prepare: $unit with $name = $value in $file"
done
