[options]
mode cover
depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ysr_formal_svd_preempt ysr_pkg.sv ysr_svd_pkg.sv ysr_min_tree.sv ysr_svd_vtime.sv ysr_svd_ring.sv ysr_svd_phase.sv ysr_svd_suspend.sv ysr_svd_sched.sv ysr_formal_svd_preempt.sv
prep -top ysr_formal_svd_preempt

[files]
rtl/ysr_pkg.sv
rtl/ysr_svd_pkg.sv
rtl/ysr_min_tree.sv
rtl/ysr_svd_vtime.sv
rtl/ysr_svd_ring.sv
rtl/ysr_svd_phase.sv
rtl/ysr_svd_suspend.sv
rtl/ysr_svd_sched.sv
formal/ysr_formal_svd_env.svh
formal/ysr_formal_svd_preempt.sv
