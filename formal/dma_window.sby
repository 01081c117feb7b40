[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ysr_formal_dma_window ysr_pkg.sv ysr_dma_pkg.sv ysr_dma_window.sv ysr_formal_dma_window.sv
prep -top ysr_formal_dma_window

[files]
rtl/ysr_pkg.sv
rtl/ysr_dma_pkg.sv
rtl/ysr_dma_window.sv
formal/ysr_formal_dma_window.sv
