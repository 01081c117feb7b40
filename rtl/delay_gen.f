rtl/ysr_pkg.sv
rtl/ysr_delay_pkg.sv
rtl/ysr_isqrt.sv
rtl/ysr_recip.sv
rtl/ysr_delay_load.sv
rtl/ysr_delay_walk.sv
rtl/ysr_delay_lane.sv
rtl/ysr_delay_gen.sv
