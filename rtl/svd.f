rtl/ysr_pkg.sv
rtl/ysr_svd_pkg.sv
rtl/ysr_fp_seed_pkg.sv
rtl/ysr_jacobi_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_sync.sv
rtl/ysr_fifo.sv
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
rtl/ysr_min_tree.sv
rtl/ysr_tile_fetch.sv
rtl/ysr_tile_buffer.sv
rtl/ysr_mac_array.sv
rtl/ysr_gram.sv
rtl/ysr_coef_convert.sv
rtl/ysr_pd_rank.sv
rtl/ysr_pd_power.sv
rtl/ysr_pd_recon.sv
rtl/ysr_pd_image.sv
rtl/ysr_cordic.sv
rtl/ysr_pd_velocity.sv
rtl/ysr_pd_cutoff_lag.sv
rtl/ysr_pd_cutoff.sv
rtl/ysr_pd.sv
rtl/ysr_svd_vtime.sv
rtl/ysr_svd_ring.sv
rtl/ysr_svd_phase.sv
rtl/ysr_svd_suspend.sv
rtl/ysr_svd_sched.sv
rtl/ysr_svd_save.sv
rtl/ysr_svd_restore.sv
rtl/ysr_svd.sv
