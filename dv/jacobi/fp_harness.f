rtl/ysr_pkg.sv
rtl/ysr_fp_seed_pkg.sv
rtl/ysr_jacobi_pkg.sv
rtl/ysr_fp_add.sv
rtl/ysr_fp_mul.sv
rtl/ysr_fp_recip.sv
rtl/ysr_fp_rsqrt.sv
rtl/ysr_fp_from_fixed.sv
dv/jacobi/ysr_fp_harness.sv
