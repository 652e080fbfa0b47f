#!/usr/bin/env bash
# Worst setup slack of a synthesized netlist at the slow corner, without wires

set -euo pipefail
design="$1"
netlist="$2"
here="$(cd "$(dirname "$0")" && pwd)"
platform="$FLOW_HOME/platforms/ihp-sg13g2"
script="$(mktemp /tmp/cty_slack.XXXXXX.tcl)"
cat > "$script" <<TCL
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_verilog $netlist
link_design $design
read_sdc $here/constraint.sdc
# Leave reset recovery to the layout run, because the reset net has no buffers yet
set_false_path -to [get_pins -hierarchical */RESET_B]
puts "SLACK $design setup_slow [sta::format_time [sta::worst_slack_cmd max] 3] ns"
exit
TCL
openroad -no_init -exit "$script" 2>&1 | grep -E "^SLACK|ERROR|Error" || { echo "SLACK $design missing"; exit 1; }
rm -f "$script"
