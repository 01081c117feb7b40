rtl/ysr_pkg.sv
rtl/ysr_svd_pkg.sv
rtl/ysr_fp_seed_pkg.sv
rtl/ysr_jacobi_pkg.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_sync.sv
rtl/ysr_fifo.sv
rtl/ysr_sram_1r1w_tiles.sv
rtl/ysr_fp_add.sv
rtl/ysr_fp_mul.sv
rtl/ysr_fp_recip.sv
rtl/ysr_fp_rsqrt.sv
rtl/ysr_fp_from_fixed.sv
rtl/ysr_jacobi_lane.sv
rtl/ysr_jacobi_param.sv
rtl/ysr_jacobi_unit.sv
rtl/ysr_jacobi_issue.sv
rtl/ysr_jacobi_apply.sv
rtl/ysr_jacobi_access.sv
rtl/ysr_jacobi_save.sv
rtl/ysr_jacobi.sv
rtl/ysr_svd_store.sv
rtl/ysr_eigensolver.sv
