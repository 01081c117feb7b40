rtl/ysr_pkg.sv
rtl/ysr_fire_drr.sv
rtl/ysr_fire_sched.sv
