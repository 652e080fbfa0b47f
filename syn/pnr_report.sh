#!/usr/bin/env bash
# Layout results of one flow build

set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
source "$here/openroad.sh"
design="${1:-cty_tsu}"
work="${2:?usage: pnr_report.sh DESIGN BUILD_FOLDER}"
platform="$FLOW_HOME/platforms/ihp-sg13g2"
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

script="$(mktemp /tmp/cty_pnr_report.XXXXXX.tcl)"
trap 'rm -f "$script"' EXIT
cat > "$script" <<TCL
define_corners slow fast
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Count logic cells apart from fill, tap, decap and antenna cells
set block [ord::get_db_block]
set cells 0
set physical 0
foreach inst [\$block getInsts] {
  set master [[\$inst getMaster] getName]
  if {[regexp {^sg13g2_(fill|decap|antennanp|tap)} \$master]} {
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

# Take the core area and the area of placed logic
set core [\$block getCoreArea]
set dbu [\$block getDbUnitsPerMicron]
set core_area [expr {double([\$core dx]) * [\$core dy] / \$dbu / \$dbu}]
set cell_area 0.0
foreach inst [\$block getInsts] {
  set master [\$inst getMaster]
  if {[regexp {^sg13g2_(fill|decap)} [\$master getName]]} { continue }
  set cell_area [expr {\$cell_area + double([\$master getWidth]) * [\$master getHeight] / \$dbu / \$dbu}]
}

puts [format "PNRFIG cells %d physical %d area_um2 %.0f core_um2 %.0f utilization %.1f unrouted %d" \
  \$cells \$physical \$cell_area \$core_area [expr {100.0 * \$cell_area / \$core_area}] \$unrouted]

# Report the worst setup and hold slack of every corner
foreach corner {slow fast} {
  puts "PNRFIG slack \$corner setup [format %.3f [worst_slack -max -corner \$corner]]"
  puts "PNRFIG slack \$corner hold [format %.3f [worst_slack -min -corner \$corner]]"
}
TCL

run_openroad "$script" || fail "openroad error"

# Print the figures, and fail on a missing figure or a negative result
figures="$(grep '^PNRFIG cells ' <<< "$log")" || fail "no cell figures"
read -r _ _ cells _ physical _ area _ core _ utilization _ unrouted <<< "$figures"
printf 'PNR %s cells %s physical %s area %s um2 core %s um2 utilization %s%% drc %s unrouted %s\n' \
  "$design" "$cells" "$physical" "$area" "$core" "$utilization" "$drc" "$unrouted"
status=0
[ "$drc" -eq 0 ] || status=1
[ "$unrouted" -eq 0 ] || status=1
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
