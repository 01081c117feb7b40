rtl/ysr_pkg.sv
rtl/ysr_regmap_pkg.sv
rtl/ysr_regs_pkg.sv
rtl/ysr_delay_pkg.sv
rtl/ysr_dma_pkg.sv
rtl/ysr_fp_seed_pkg.sv
rtl/ysr_jacobi_pkg.sv
rtl/ysr_svd_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_sync.sv
rtl/ysr_fifo.sv
rtl/ysr_skid.sv
rtl/ysr_rr_arb.sv
rtl/ysr_regs_axil.sv
rtl/ysr_regs_tables.sv
rtl/ysr_regs_ctx.sv
rtl/ysr_regs.sv
rtl/ysr_fire_drr.sv
rtl/ysr_fire_sched.sv
rtl/ysr_rf_store.sv
rtl/ysr_rf_ingress.sv
rtl/ysr_isqrt.sv
rtl/ysr_recip.sv
rtl/ysr_delay_load.sv
rtl/ysr_delay_walk.sv
rtl/ysr_delay_lane.sv
rtl/ysr_delay_gen.sv
rtl/ysr_sine_rom.sv
rtl/ysr_bf_lane.sv
rtl/ysr_adder_tree.sv
rtl/ysr_bf_datapath.sv
rtl/ysr_compound_fifo.sv
rtl/ysr_compound_buffer.sv
rtl/ysr_compound_pack.sv
rtl/ysr_compound.sv
rtl/ysr_dma_window.sv
rtl/ysr_dma_select.sv
rtl/ysr_dma_records.sv
rtl/ysr_dma_axi.sv
rtl/ysr_dma_burst.sv
rtl/ysr_dma_intake.sv
rtl/ysr_dma_program.sv
rtl/ysr_dma_frame.sv
rtl/ysr_dma_image.sv
rtl/ysr_dma_filtered.sv
rtl/ysr_dma_save.sv
rtl/ysr_dma_status.sv
rtl/ysr_dma_tile.sv
rtl/ysr_dma.sv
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
rtl/ysr_top.sv
