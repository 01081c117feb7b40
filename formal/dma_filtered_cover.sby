[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D FILTERED_COVER --top ysr_formal_dma_filtered ysr_pkg.sv ysr_dma_pkg.sv ysr_fifo.sv ysr_rr_arb.sv ysr_dma_records.sv ysr_dma_burst.sv ysr_dma_intake.sv ysr_dma_filtered.sv ysr_dma_filtered_check.sv ysr_dma_hold_check.sv ysr_formal_dma_dead.sv ysr_formal_dma_filtered.sv
prep -top ysr_formal_dma_filtered

[files]
rtl/ysr_pkg.sv
rtl/ysr_dma_pkg.sv
rtl/ysr_fifo.sv
rtl/ysr_rr_arb.sv
rtl/ysr_dma_records.sv
rtl/ysr_dma_burst.sv
rtl/ysr_dma_intake.sv
rtl/ysr_dma_filtered.sv
dv/dma/ysr_dma_filtered_check.sv
dv/dma/ysr_dma_hold_check.sv
formal/ysr_formal_dma_dead.sv
formal/ysr_formal_dma_filtered.sv
