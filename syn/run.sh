#!/usr/bin/env bash
# Synthesis and layout through the stock OpenROAD flow

set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
repo="$(cd "$here/.." && pwd)"
work="${CTY_SYN_BUILD:-/tmp/cty_syn${repo//\//_}}"
cores="$(nproc)"
stage="${1:-synth}"
units=(cty_stamp cty_rxparse cty_txins cty_flood cty_regs)

# Run one flow stage for one design in its own folder
flow() {
  local design="$1" target="$2" jobs="$3"
  rm -rf "${work:?}/$design"
  mkdir -p "$work/$design"
  (cd "$work/$design" && make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$here/config.mk" DESIGN_NAME="$design" \
    WORK_HOME="$work/$design" NUM_CORES="$jobs" "$target") \
    > "$work/$design.log" 2>&1 || { echo "flow $target failed for $design, see $work/$design.log"; return 1; }
}

# Print the cell and flop count of one synthesized design
cells() {
  local design="$1"
  local stat="$work/$design/reports/ihp-sg13g2/$design/base/synth_stat.txt"
  [ -f "$stat" ] || { echo "missing $stat"; return 1; }
  awk -v name="$design" '
    $NF == "cells" && total == "" { total = $1 }
    $NF ~ /^sg13g2_dfrbp/ { flops += $1 }
    END { if (total == "") exit 1; printf "CELLS %-14s %6d  flops %5d\n", name, total, flops }
  ' "$stat"
}

case "$stage" in
  synth)
    shift
    designs=("$@")
    if [ "${#designs[@]}" -eq 0 ]; then
      designs=(cty_regress cty_timebase "${units[@]}" cty_tsu)
    fi
    echo "== synth ${designs[*]}"
    pids=()
    for design in "${designs[@]}"; do
      flow "$design" synth 1 & pids+=($!)
    done
    status=0
    for pid in "${pids[@]}"; do wait "$pid" || status=1; done
    [ "$status" -eq 0 ] || exit 1
    for design in "${designs[@]}"; do
      cells "$design"
    done
    if [[ " ${designs[*]} " == *" cty_tsu "* ]]; then
      bash "$here/slack.sh" cty_tsu "$work/cty_tsu/results/ihp-sg13g2/cty_tsu/base/1_2_yosys.v"
    fi
    ;;
  pnr)
    echo "== pnr cty_tsu"
    flow cty_tsu finish "$cores"
    grep -hE "setup|hold|slack|drc|DRC" "$work/cty_tsu/reports/ihp-sg13g2/cty_tsu/base/6_finish.rpt" | head -40 || true
    ;;
  *)
    echo "usage: run.sh synth [design ...] | pnr"
    exit 2
    ;;
esac
