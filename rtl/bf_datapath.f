rtl/ysr_pkg.sv
rtl/ysr_sine_rom.sv
rtl/ysr_bf_lane.sv
rtl/ysr_adder_tree.sv
rtl/ysr_bf_datapath.sv
