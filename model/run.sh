#!/bin/sh
# Build and check the Murphi models
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../build/model}
mkdir -p "$out"

for model in flood_msgs fit_pipeline; do
  [ -f "$here/$model.m" ] || { echo "FAIL $model: model file missing"; exit 1; }
  echo "== $model: generating verifier"
  rumur --deadlock-detection stuck --output "$out/$model.c" "$here/$model.m"
  gcc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  echo "== $model: checking"
  start=$(date +%s)
  if timeout 300 "$out/$model" > "$out/$model.log" 2>&1; then
    tail -n 4 "$out/$model.log"
    echo "PASS $model in $(( $(date +%s) - start )) s"
  else
    grep -m 3 -E "failed|error|deadlock|liveness" "$out/$model.log" || tail -n 20 "$out/$model.log"
    echo "FAIL $model, trace in $out/$model.log"
    exit 1
  fi
done
