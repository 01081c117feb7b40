rtl/ysr_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_sync.sv
rtl/ysr_fifo.sv
rtl/ysr_skid.sv
rtl/ysr_rr_arb.sv
