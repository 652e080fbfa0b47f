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

# Give the TSCH block's pass-through of the TSU's radio TX port 1.25 ns in
# each direction. The TSU's TX inputs then arrive that much later, and its TX
# outputs must leave that much earlier. Ports of the other block are absent
# and match nothing.
set pass_delay 1.25
set tsu_tx_in  [get_ports -quiet {radio_tsu_tx_ready radio_tsu_tx_start radio_tsu_cca_abort}]
set tsu_tx_out [get_ports -quiet {tsu_radio_tx_valid tsu_radio_tx_data*}]
set tsch_pass_in  [get_ports -quiet {tsu_tsch_tx_valid tsu_tsch_tx_data*}]
set tsch_pass_out [get_ports -quiet {tsch_tsu_tx_ready tsch_tsu_tx_start tsch_tsu_cca_abort}]
set_input_delay  -max [expr $port_delay + $pass_delay] -clock clk $tsu_tx_in
set_output_delay -max [expr $port_delay + $pass_delay] -clock clk $tsu_tx_out
set_input_delay  -max [expr $clk_period - $port_delay - $pass_delay] -clock clk $tsch_pass_in
set_output_delay -max [expr $clk_period - $port_delay - $pass_delay] -clock clk $tsch_pass_out

# Deliver the TSU's time port within the TSCH block's input budget
set_output_delay -max [expr $clk_period - $port_delay] -clock clk \
  [get_ports -quiet -filter "direction == output" tsu_tsch_*]

# Time the asynchronous reset input as a data pin of the synchronizer only
set_input_delay  -max $port_delay -clock clk [get_ports rst_n]
set_input_delay  -min 0.5 -clock clk [get_ports rst_n]
