[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D BUS_COVER --top ysr_formal_dma ysr_pkg.sv ysr_dma_pkg.sv ysr_ram_1r1w.sv ysr_sram_1r1w_tiles.sv ysr_fifo.sv ysr_rr_arb.sv ysr_dma_window.sv ysr_dma_select.sv ysr_dma_records.sv ysr_dma_axi.sv ysr_dma_burst.sv ysr_dma_intake.sv ysr_dma_program.sv ysr_dma_frame.sv ysr_dma_image.sv ysr_dma_filtered.sv ysr_dma_save.sv ysr_dma_status.sv ysr_dma_tile.sv ysr_dma.sv ysr_formal_dma.sv
prep -top ysr_formal_dma
# the head buffers of the descriptor programs become free values, which only adds behaviour, so that frames
# and images reach the bus within the depth
flatten
cutpoint w:dut.head w:dut.head_valid w:dut.ended
# memories become flops, or the word-level netlist shows a false loop through a memory read
memory_map
opt -fast

[files]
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
formal/ysr_formal_dma.sv
