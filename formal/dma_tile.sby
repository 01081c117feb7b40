[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top ysr_formal_dma_tile ysr_pkg.sv ysr_dma_pkg.sv ysr_dma_tile.sv ysr_formal_dma_tile.sv
prep -top ysr_formal_dma_tile
memory_map
opt -fast

[files]
rtl/ysr_pkg.sv
rtl/ysr_dma_pkg.sv
rtl/ysr_dma_tile.sv
formal/ysr_formal_dma_tile.sv
