-f rtl/regs.f
dv/regs/ysr_regs_tb.sv
