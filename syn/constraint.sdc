# Clarity-TSU timing constraints

set clk_period 12.5

create_clock -name clk -period $clk_period [get_ports clk]

# Budget the ports as the radio and host sit in the same clock domain
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max [expr $clk_period * 0.30] -clock clk $inputs
set_input_delay  -min 0.5 -clock clk $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock clk [all_outputs]
set_output_delay -min 0.5 -clock clk [all_outputs]

# Time the asynchronous reset input as a data pin of the synchronizer only
set_input_delay  -max [expr $clk_period * 0.30] -clock clk [get_ports rst_n]
set_input_delay  -min 0.5 -clock clk [get_ports rst_n]
