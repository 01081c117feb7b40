rtl/ysr_pkg.sv
rtl/ysr_regmap_pkg.sv
rtl/ysr_regs_pkg.sv
rtl/ysr_svd_pkg.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_regs_axil.sv
rtl/ysr_regs_tables.sv
rtl/ysr_regs_ctx.sv
rtl/ysr_regs.sv
