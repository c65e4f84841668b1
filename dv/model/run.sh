#!/bin/sh
# Check the protocol models with rumur. Usage: run.sh [build folder]
set -e

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/model}
mkdir -p "$build"

status=0
for model in link port; do
  rumur --deadlock-detection off --threads 2 "$here/$model.m" -o "$build/$model.c"
  cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread
  echo "== $model"
  if timeout 300 "$build/$model" > "$build/$model.log" 2>&1; then
    grep -A 6 "^Status:" "$build/$model.log" | sed '/^\s*$/d'
  else
    grep -B 2 -A 3 "^Status:\|error trace" "$build/$model.log" | head -20 || true
    echo "$model: FAILED (see $build/$model.log)"
    status=1
  fi
done
exit $status
