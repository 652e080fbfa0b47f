#!/usr/bin/env bash
# Setup slack of a synthesized netlist at the slow corner, without wires

set -euo pipefail
design="$1"
netlist="$2"
here="$(cd "$(dirname "$0")" && pwd)"
source "$here/openroad.sh"
platform="$FLOW_HOME/platforms/ihp-sg13g2"
script="$(mktemp /tmp/cty_slack.XXXXXX.tcl)"
trap 'rm -f "$script"' EXIT

# Read the packet RAM macro for the TSCH blocks
sram="$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram"
macro=RM_IHPSG13_1P_512x32_c2_bm_bist
macro_views=""
case "$design" in
  cty_tsch*)
    macro_views="read_lef $sram/lef/$macro.lef
read_liberty $sram/lib/${macro}_slow_1p08V_125C.lib"
    ;;
esac

cat > "$script" <<TCL
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
$macro_views
read_verilog $netlist
link_design $design
read_sdc $here/constraint.sdc

# Leave reset recovery to the layout run, because the reset net has no buffers yet
set_false_path -to [get_pins -hierarchical */RESET_B]

# Require the clock on every flop, behind a clock gate or not
set registers [llength [all_registers]]
set clocked [llength [all_registers -clock clk]]
if { \$clocked != \$registers } {
  puts "SLACK $design failed: [expr \$registers - \$clocked] of \$registers flops see no clock"
  exit 1
}

# Require a clock-gating check on every gate enable
set gates [get_cells -quiet -hierarchical -filter "ref_name == sg13g2_lgcp_1"]
set enable "none"
if { [llength \$gates] > 0 } {
  set pins [get_pins -of_objects \$gates -filter "lib_pin_name == GATE"]
  set ends [find_timing_paths -to \$pins -path_delay max -endpoint_path_count 1 \
    -group_path_count [llength \$pins]]
  if { [llength \$ends] != [llength \$gates] } {
    puts "SLACK $design failed: [llength \$ends] of [llength \$gates] gate enables are checked"
    exit 1
  }
  set worst [[lindex \$ends 0] slack]
  foreach end \$ends { set worst [expr min(\$worst, [\$end slack])] }
  set enable "[sta::format_time \$worst 3] ns"
}

puts "SLACK $design setup_slow [sta::format_time [sta::worst_slack_cmd max] 3] ns enable_slow \$enable"
TCL

# Keep only the result line, and fail on any tool error
run_openroad "$script" || { echo "SLACK $design failed: openroad error"; exit 1; }
grep -E "^SLACK $design " <<< "$log" || { echo "SLACK $design missing"; exit 1; }
! grep -q "^SLACK $design failed" <<< "$log"
