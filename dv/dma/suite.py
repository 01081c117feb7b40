SUITES = [
    dict(name="dma", toplevel="ysr_dma_tb", filelist="dv/dma/dma_tb.f",
         test_module="test_dma,test_dma_filtered,test_dma_save,test_dma_status,test_dma_program_busy,"
                     "test_dma_abandoned_bursts",
         seeds=[1, 2], timeout_minutes=15),
]
