rtl/ysr_pkg.sv
rtl/ysr_fire_drr.sv
rtl/ysr_fire_sched.sv
rtl/ysr_rf_ingress.sv
dv/rf_ingress/ysr_acq_handover_tb.sv
