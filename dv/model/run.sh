#!/usr/bin/env bash
# Model-check the replay protocol and the queue entry life cycle.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${MODEL_BUILD:-$root/build/model}
mkdir -p "$build"

for model in replay queue; do
  echo "model: generating the $model checker"
  rumur --deadlock-detection stuck "$root/dv/model/$model.m" --output "$build/$model.c"

  echo "model: compiling the $model checker"
  cc -std=c11 -O2 -mcx16 "$build/$model.c" -o "$build/$model" -lpthread

  echo "model: checking $model"
  start=$(date +%s)
  if ! "$build/$model" > "$build/$model.log" 2>&1; then
    grep -E "error|violated|failed" "$build/$model.log" | head -5
    echo "model: $model FAILED, trace in $build/$model.log"
    exit 1
  fi
  if ! grep -q "No error found" "$build/$model.log"; then
    echo "model: $model gave no verdict, see $build/$model.log"
    exit 1
  fi
  states=$(grep -oE "[0-9]+ states" "$build/$model.log" | tail -1)
  echo "model: $model passed in $(($(date +%s) - start)) s ($states)"
done
