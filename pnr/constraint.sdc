# 600 MHz, times in picoseconds as the ASAP7 libraries give them
create_clock -name clk -period 1667 [get_ports clk]

# Setup at the ports is timed against a virtual copy of clk that the layout aligns with the clock tree,
# because the flops on the other side of each port hang on the same balanced tree.
create_clock -name clk_port -period 1667

# Hold takes a smaller margin than setup because it compares one edge with itself, so jitter drops out and
# the margin covers skew and extraction alone.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_port}]

# maximum port delays, every port but the clock
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max 500 -clock clk_port $inputs
set_output_delay -max 500 -clock clk_port [all_outputs]

# Minimum port delays are referred to the clock pin of one flop, so that hold at each corner sees the tree
# of that corner. The virtual clock takes one latency for both corners, the early one from the fast tree and
# the late one from the slow tree, and hold repair would pad every input that enters a register directly by
# the difference. The skew between that flop and the others is covered by the 50 ps minimum delay.
set reference [lindex [get_pins -quiet -filter "lib_pin_name == CLK" [all_registers -edge_triggered -clock_pins]] 0]
set_input_delay -min 50 -clock clk -add_delay -reference_pin $reference $inputs
set_output_delay -min 50 -clock clk -add_delay -reference_pin $reference [all_outputs]
