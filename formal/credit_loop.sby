[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ysr_formal_credit_loop ysr_pkg.sv ysr_fire_drr.sv ysr_fire_sched.sv ysr_ram_sp.sv ysr_rf_store.sv ysr_rf_ingress.sv ysr_formal_ingress_check.sv ysr_formal_sched_check.sv ysr_formal_credit_loop.sv
prep -top ysr_formal_credit_loop

[files]
rtl/ysr_pkg.sv
rtl/ysr_fire_drr.sv
rtl/ysr_fire_sched.sv
rtl/ysr_ram_sp.sv
rtl/ysr_rf_store.sv
rtl/ysr_rf_ingress.sv
formal/ysr_formal_ingress_check.sv
formal/ysr_formal_sched_check.sv
formal/ysr_formal_credit_loop.sv
