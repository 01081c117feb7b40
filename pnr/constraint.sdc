# 600 MHz, times in picoseconds as the ASAP7 libraries give them
create_clock -name clk -period 1667 [get_ports clk]

# The ports are timed against a virtual copy of clk that the layout aligns with the clock tree, because the
# flops on the other side of each port hang on the same balanced tree. Against the ideal clock, every input
# would miss hold by the insertion delay.
create_clock -name clk_port -period 1667

# Hold takes a smaller margin than setup because it compares one edge with itself, so jitter drops out and
# the margin covers skew and extraction alone.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_port}]

# port budgets, every port but the clock
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 500 -clock clk_port $inputs
set_input_delay -min 50 -clock clk_port $inputs
set_output_delay -max 500 -clock clk_port [all_outputs]
set_output_delay -min 50 -clock clk_port [all_outputs]
