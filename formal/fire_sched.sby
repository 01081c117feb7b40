[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ysr_formal_fire_sched ysr_pkg.sv ysr_fire_drr.sv ysr_fire_sched.sv ysr_formal_sched_check.sv ysr_formal_fire_sched.sv
prep -top ysr_formal_fire_sched

[files]
rtl/ysr_pkg.sv
rtl/ysr_fire_drr.sv
rtl/ysr_fire_sched.sv
formal/ysr_formal_sched_check.sv
formal/ysr_formal_fire_sched.sv
