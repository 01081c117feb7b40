create_clock -name clk -period 1667 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max 500 -clock clk $inputs
set_input_delay -min 50 -clock clk $inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# the reset is released through its own synchronizer and is not timed as data at the port
set_false_path -from [get_ports rst_n]
