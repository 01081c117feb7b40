[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ysr_formal_compound ysr_pkg.sv ysr_ram_sp.sv ysr_ram_1r1w.sv ysr_fifo.sv ysr_compound_fifo.sv ysr_compound_buffer.sv ysr_compound_pack.sv ysr_compound.sv ysr_formal_compound.sv
prep -top ysr_formal_compound

[files]
rtl/ysr_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_fifo.sv
rtl/ysr_compound_fifo.sv
rtl/ysr_compound_buffer.sv
rtl/ysr_compound_pack.sv
rtl/ysr_compound.sv
formal/ysr_formal_compound.sv
