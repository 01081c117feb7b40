-f rtl/ysr_top.f
dv/top/ysr_top_tb.sv
