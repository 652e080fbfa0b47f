# Clarity-TSU and Clarity-TSCH timing constraints

set clk_period 12.5

create_clock -name clk -period $clk_period [get_ports clk]

# Budget the ports as the radio and host sit in the same clock domain
set port_delay [expr $clk_period * 0.30]
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max $port_delay -clock clk $inputs
set_input_delay  -min 0.5 -clock clk $inputs
set_output_delay -max $port_delay -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]

# Nets between the two blocks. The TSCH block passes the TSU's radio TX port
# through gates, in 1.0 ns each way, and each crossing between the blocks
# keeps 0.25 ns for wire and clock skew. A driver holds its output at least
# 0.5 ns after the edge, and a receiver counts on 0.25 ns of it.
set pass_delay 1.0
set wire_delay 0.25
set driver_hold 0.5
set tsu_ports {radio_tsu_tx_ready radio_tsu_tx_start radio_tsu_cca_abort
  tsu_radio_tx_valid tsu_radio_tx_data tsu_tsch_network_time tsu_tsch_sync
  tsu_tsch_step tsu_tsch_sync_frame}
set tsch_ports {tsu_tsch_tx_valid tsu_tsch_tx_data tsch_tsu_tx_ready
  tsch_tsu_tx_start tsch_tsu_cca_abort tsu_tsch_network_time tsu_tsch_sync
  tsu_tsch_step tsu_tsch_sync_frame}

# Require every named port of a whole block, so that a misspelt name fails
proc block_ports {names} {
  foreach name $names {
    if { [llength [get_ports -quiet $name]] == 0 } {
      error "constraint.sdc: port $name not found"
    }
  }
}

if { [llength [get_ports -quiet tsu_host_irq]] > 0 } {
  block_ports $tsu_ports
  set_input_delay  -max [expr $port_delay + $pass_delay + $wire_delay] -clock clk \
    [get_ports {radio_tsu_tx_ready radio_tsu_tx_start radio_tsu_cca_abort}]
  set_input_delay  -min [expr $driver_hold - $wire_delay] -clock clk \
    [get_ports {radio_tsu_tx_ready radio_tsu_tx_start radio_tsu_cca_abort}]
  set_output_delay -max [expr $port_delay + $pass_delay + $wire_delay] -clock clk \
    [get_ports {tsu_radio_tx_valid tsu_radio_tx_data}]
  set_output_delay -max [expr $clk_period - $port_delay + $wire_delay] -clock clk \
    [get_ports {tsu_tsch_network_time tsu_tsch_sync tsu_tsch_step tsu_tsch_sync_frame}]
  set_output_delay -min [expr -$driver_hold] -clock clk \
    [get_ports {tsu_radio_tx_valid tsu_radio_tx_data tsu_tsch_network_time tsu_tsch_sync
      tsu_tsch_step tsu_tsch_sync_frame}]
}

if { [llength [get_ports -quiet tsch_host_irq]] > 0 } {
  block_ports $tsch_ports
  set_input_delay  -max [expr $clk_period - $port_delay - $pass_delay] -clock clk \
    [get_ports {tsu_tsch_tx_valid tsu_tsch_tx_data}]
  set_input_delay  -min [expr $driver_hold - $wire_delay] -clock clk \
    [get_ports {tsu_tsch_tx_valid tsu_tsch_tx_data tsu_tsch_network_time tsu_tsch_sync
      tsu_tsch_step tsu_tsch_sync_frame}]
  set_output_delay -max [expr $clk_period - $port_delay - $pass_delay] -clock clk \
    [get_ports {tsch_tsu_tx_ready tsch_tsu_tx_start tsch_tsu_cca_abort}]
  set_output_delay -min [expr -$driver_hold] -clock clk \
    [get_ports {tsch_tsu_tx_ready tsch_tsu_tx_start tsch_tsu_cca_abort}]
}

# Time the asynchronous reset input as a data pin of the synchronizer only
set_input_delay  -max $port_delay -clock clk [get_ports rst_n]
set_input_delay  -min 0.5 -clock clk [get_ports rst_n]
