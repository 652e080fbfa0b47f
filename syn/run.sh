#!/usr/bin/env bash
# Synthesis and layout through the stock OpenROAD flow

set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
repo="$(cd "$here/.." && pwd)"
work="${CTY_SYN_BUILD:-/tmp/cty_syn${repo//\//_}}"
cores="${CTY_SYN_CORES:-$(nproc)}"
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

# Print cells, flops, clock gates, buffers, RAM macros and slack of one
# synthesized design. The cell count leaves out the macros.
report() {
  local design="$1"
  local stat="$work/$design/reports/ihp-sg13g2/$design/base/synth_stat.txt"
  local netlist="$work/$design/results/ihp-sg13g2/$design/base/1_2_yosys.v"
  local counts slack
  [ -f "$stat" ] || { echo "SYNTH $design failed: missing $stat"; return 1; }
  [ -f "$netlist" ] || { echo "SYNTH $design failed: missing $netlist"; return 1; }

  # Require the cell rows to add up to the total
  counts="$(awk -v name="$design" '
    $0 == "=== " name " ===" { found = 1 }
    found && $NF == "cells" && total == "" { total = $1; next }
    found && total != "" && $NF ~ /^sg13g2_/ {
      sum += $1
      if ($NF ~ /^sg13g2_s?df/) flops += $1
      if ($NF == "sg13g2_lgcp_1") gates += $1
      if ($NF ~ /^sg13g2_buf_/) buffers += $1
    }
    found && total != "" && $NF ~ /^RM_IHPSG13_/ {
      sum += $1
      macros += $1
    }
    END {
      if (total == "" || sum != total) exit 1
      printf "cells %6d  flops %5d  gates %4d  buffers %5d", total - macros, flops, gates, buffers
      if (macros > 0) printf "  macros %d", macros
    }
  ' "$stat")" || { echo "SYNTH $design failed: cell table in $stat not parsed"; return 1; }

  slack="$(bash "$here/slack.sh" "$design" "$netlist")" || { echo "$slack"; echo "SYNTH $design failed: no slack"; return 1; }
  printf "SYNTH %-13s %s  %s\n" "$design" "$counts" "${slack#SLACK $design }"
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
    for design in "${designs[@]}"; do
      report "$design" || status=1
    done
    exit "$status"
    ;;
  pnr)
    shift
    designs=("$@")
    if [ "${#designs[@]}" -eq 0 ]; then
      designs=(cty_tsu cty_tsch)
    fi
    status=0
    for design in "${designs[@]}"; do
      echo "== pnr $design on $cores cores"
      if flow "$design" finish "$cores"; then
        bash "$here/pnr_report.sh" "$design" "$work" || status=1
      else
        status=1
      fi
    done
    exit "$status"
    ;;
  *)
    echo "usage: run.sh synth [design ...] | pnr [design ...]"
    exit 2
    ;;
esac
