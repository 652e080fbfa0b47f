#!/usr/bin/env bash
# Layout results of one flow build

set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
source "$here/openroad.sh"
design="${1:-cty_tsu}"
work="${2:?usage: pnr_report.sh DESIGN BUILD_FOLDER}"
results="$work/$design/results/ihp-sg13g2/$design/base"
logs="$work/$design/logs/ihp-sg13g2/$design/base"
reports="$work/$design/reports/ihp-sg13g2/$design/base"

fail() {
  echo "PNR $design failed: $*"
  exit 1
}

# Require every file the figures come from
for file in "$results/6_final.odb" "$results/6_final.sdc" "$results/6_final.spef" \
  "$logs/5_2_route.log" "$reports/6_finish.rpt"; do
  [ -s "$file" ] || fail "missing $file"
done

# Take the router's violation count after its last iteration
drc="$(sed -n 's/^\[INFO DRT-0199\] *Number of violations = \([0-9][0-9]*\)\.$/\1/p' \
  "$logs/5_2_route.log" | tail -n 1)"
[ -n "$drc" ] || fail "no violation count in $logs/5_2_route.log"

# Ask the flow for the liberty files of each corner, macros included
libs() {
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" DESIGN_NAME="$design" \
    "print-$1_LIB_FILES" | sed -n "s/^$1_LIB_FILES: //p"
}
slow_libs="$(libs SLOW)"
fast_libs="$(libs FAST)"
[ -n "$slow_libs" ] && [ -n "$fast_libs" ] || fail "no liberty files from the flow"

script="$(mktemp /tmp/cty_pnr_report.XXXXXX.tcl)"
trap 'rm -f "$script"' EXIT
cat > "$script" <<TCL
define_corners slow fast
foreach lib {$slow_libs} { read_liberty -corner slow \$lib }
foreach lib {$fast_libs} { read_liberty -corner fast \$lib }
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Count logic cells apart from macros and from fill, tap, decap and antenna
# cells
set block [ord::get_db_block]
set cells 0
set physical 0
set macros 0
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  if {[\$master isBlock]} {
    incr macros
  } elseif {[regexp {^sg13g2_(fill|decap|antennanp|tap)} [\$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [\$block getNets] {
  if {[\$net getSigType] ne "SIGNAL"} { continue }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} { continue }
  if {[\$net getWire] eq "NULL"} { incr unrouted }
}

# Take the core area and the area of placed cells and macros
set core [\$block getCoreArea]
set dbu [\$block getDbUnitsPerMicron]
set core_area [expr {double([\$core dx]) * [\$core dy] / \$dbu / \$dbu}]
set cell_area 0.0
set macro_area 0.0
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  if {[regexp {^sg13g2_(fill|decap)} [\$master getName]]} { continue }
  set area [expr {double([\$master getWidth]) * [\$master getHeight] / \$dbu / \$dbu}]
  if {[\$master isBlock]} {
    set macro_area [expr {\$macro_area + \$area}]
  } else {
    set cell_area [expr {\$cell_area + \$area}]
  }
}

# Count nets with an antenna violation
set antenna [check_antennas]

puts [format "PNRFIG cells %d physical %d macros %d area_um2 %.0f macro_um2 %.0f core_um2 %.0f utilization %.1f unrouted %d antenna %d" \
  \$cells \$physical \$macros \$cell_area \$macro_area \$core_area \
  [expr {100.0 * (\$cell_area + \$macro_area) / \$core_area}] \$unrouted \$antenna]

# Report the worst setup and hold slack of every corner
foreach corner {slow fast} {
  puts "PNRFIG slack \$corner setup [format %.3f [worst_slack -max -corner \$corner]]"
  puts "PNRFIG slack \$corner hold [format %.3f [worst_slack -min -corner \$corner]]"
}
TCL

run_openroad "$script" || fail "openroad error"

# Print the figures, and fail on a missing figure or a negative result
figures="$(grep '^PNRFIG cells ' <<< "$log")" || fail "no cell figures"
read -r _ _ cells _ physical _ macros _ area _ macro_area _ core _ utilization _ unrouted _ antenna <<< "$figures"
[ -n "$antenna" ] || fail "cell figures incomplete"
printf 'PNR %s cells %s physical %s macros %s area %s um2 macro area %s um2 core %s um2 utilization %s%%\n' \
  "$design" "$cells" "$physical" "$macros" "$area" "$macro_area" "$core" "$utilization"
printf 'PNR %s drc %s unrouted %s antenna %s\n' "$design" "$drc" "$unrouted" "$antenna"
status=0
[ "$drc" -eq 0 ] || status=1
[ "$unrouted" -eq 0 ] || status=1
[ "$antenna" -eq 0 ] || status=1
for corner in slow fast; do
  for check in setup hold; do
    slack="$(sed -n "s/^PNRFIG slack $corner $check //p" <<< "$log")"
    [ -n "$slack" ] || fail "no $check slack at the $corner corner"
    printf 'PNR %s %-4s %-5s slack %7s ns\n' "$design" "$corner" "$check" "$slack"
    awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && status=1
  done
done
[ "$status" -eq 0 ] && echo "PNR $design PASS" || echo "PNR $design FAIL"
exit "$status"
