#!/usr/bin/env bash
# Synthesis and layout through the stock OpenROAD flow

set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
work="${CTY_SYN_BUILD:-/tmp/cty_syn}"
cores="$(nproc)"
stage="${1:-synth}"

# Run one flow stage for one design
flow() {
  local design="$1" target="$2"
  mkdir -p "$work/$design"
  (cd "$work/$design" && make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$here/config.mk" DESIGN_NAME="$design" \
    WORK_HOME="$work/$design" NUM_CORES="$cores" "$target")
}

# Report cells per module and the synthesized slack at the slow corner
report() {
  local design="$1"
  local base="$work/$design"
  local stat="$base/reports/ihp-sg13g2/$design/base/synth_stat.txt"
  [ -f "$stat" ] || { echo "missing $stat"; exit 1; }
  python3 "$here/cells.py" "$stat"
  "$here/slack.sh" "$design" "$base/results/ihp-sg13g2/$design/base/1_synth.v"
}

case "$stage" in
  synth)
    for design in cty_regress cty_timebase cty_tsu; do
      echo "== synth $design"
      flow "$design" synth
      report "$design"
    done
    ;;
  pnr)
    echo "== pnr cty_tsu"
    flow cty_tsu finish
    ;;
  *)
    echo "usage: run.sh synth|pnr"
    exit 2
    ;;
esac
