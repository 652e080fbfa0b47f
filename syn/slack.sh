#!/usr/bin/env bash
# Worst setup slack of a synthesized netlist at the slow corner, without wires

set -euo pipefail
design="$1"
netlist="$2"
here="$(cd "$(dirname "$0")" && pwd)"
lib="$FLOW_HOME/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
script="$(mktemp /tmp/cty_slack.XXXXXX.tcl)"
cat > "$script" <<TCL
read_liberty $lib
read_verilog $netlist
link_design $design
read_sdc $here/constraint.sdc
puts "SLACK $design setup_slow [sta::format_time [sta::worst_slack_cmd max] 3] ns"
exit
TCL
openroad -no_init -exit "$script" 2>&1 | grep -E "^SLACK|Error" || true
rm -f "$script"
