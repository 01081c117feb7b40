rtl/ysr_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_fifo.sv
rtl/ysr_compound_fifo.sv
rtl/ysr_compound_buffer.sv
rtl/ysr_compound_pack.sv
rtl/ysr_compound.sv
