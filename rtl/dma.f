rtl/ysr_pkg.sv
rtl/ysr_dma_pkg.sv
rtl/ysr_ram_1r1w.sv
rtl/ysr_sram_1r1w_tiles.sv
rtl/ysr_fifo.sv
rtl/ysr_rr_arb.sv
rtl/ysr_dma_window.sv
rtl/ysr_dma_select.sv
rtl/ysr_dma_records.sv
rtl/ysr_dma_axi.sv
rtl/ysr_dma_burst.sv
rtl/ysr_dma_intake.sv
rtl/ysr_dma_program.sv
rtl/ysr_dma_frame.sv
rtl/ysr_dma_image.sv
rtl/ysr_dma_filtered.sv
rtl/ysr_dma_save.sv
rtl/ysr_dma_status.sv
rtl/ysr_dma_tile.sv
rtl/ysr_dma.sv
