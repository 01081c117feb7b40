[options]
mode cover
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D WINDOW_COVER --top ysr_formal_dma_axi ysr_pkg.sv ysr_dma_pkg.sv ysr_fifo.sv ysr_rr_arb.sv ysr_dma_window.sv ysr_dma_select.sv ysr_dma_axi.sv ysr_formal_dma_axi.sv
prep -top ysr_formal_dma_axi

[files]
rtl/ysr_pkg.sv
rtl/ysr_dma_pkg.sv
rtl/ysr_fifo.sv
rtl/ysr_rr_arb.sv
rtl/ysr_dma_window.sv
rtl/ysr_dma_select.sv
rtl/ysr_dma_axi.sv
formal/ysr_formal_dma_axi.sv
