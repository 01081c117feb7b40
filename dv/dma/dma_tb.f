-f rtl/dma.f
dv/dma/ysr_dma_tb.sv
