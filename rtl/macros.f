rtl/ysr_sram_sp_tiles.sv
rtl/ysr_sram_1r1w_tiles.sv
