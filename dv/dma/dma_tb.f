-f rtl/dma.f
dv/dma/ysr_dma_filtered_check.sv
dv/dma/ysr_dma_hold_check.sv
dv/dma/ysr_dma_bind.sv
dv/dma/ysr_dma_tb.sv
