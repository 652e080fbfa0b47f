#!/bin/sh
# Build and check the Murphi models
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../build/model}
threads=${MODEL_THREADS:-2}
mkdir -p "$out"

# Generate, compile and run one verifier
check() {
  name=$1
  echo "== $name: generating verifier"
  rumur --threads "$threads" --deadlock-detection stuck --output "$out/$name.c" "$2"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  echo "== $name: checking with $threads threads"
  start=$(date +%s)
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    grep -A 2 "State Space Explored" "$out/$name.log" | tail -n 1
    echo "PASS $name in $(( $(date +%s) - start )) s"
  else
    grep -m 3 -E "failed|error|deadlock|liveness" "$out/$name.log" || tail -n 20 "$out/$name.log"
    echo "FAIL $name, trace in $out/$name.log"
    exit 1
  fi
}

for model in flood_msgs fit_pipeline tsch_ack tsch_prefetch; do
  [ -f "$here/$model.m" ] || { echo "FAIL $model: model file missing"; exit 1; }
  check "$model" "$here/$model.m"
done

# Let copies of the remembered root arrive however late, with one timeout
sed -e 's/^  LATE_REMEMBERED_ROOT: false;/  LATE_REMEMBERED_ROOT: true;/' \
    -e 's/^  MAX_TIMEOUTS: 0; /  MAX_TIMEOUTS: 1; /' \
    "$here/flood_msgs.m" > "$out/flood_msgs_late.m"
if ! grep -q "^  LATE_REMEMBERED_ROOT: true;" "$out/flood_msgs_late.m" ||
   ! grep -q "^  MAX_TIMEOUTS: 1; " "$out/flood_msgs_late.m"; then
  echo "FAIL flood_msgs_late: constants not found in flood_msgs.m"
  exit 1
fi
check flood_msgs_late "$out/flood_msgs_late.m"
