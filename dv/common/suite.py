SUITES = [
    dict(name="common_fifo", toplevel="ysr_fifo", filelist="rtl/common.f", test_module="test_fifo",
         parameters={"Depth": 5}, seeds=[1, 2, 3]),
    dict(name="common_skid", toplevel="ysr_skid", filelist="rtl/common.f", test_module="test_skid",
         seeds=[1, 2]),
    dict(name="common_arb", toplevel="ysr_rr_arb", filelist="rtl/common.f", test_module="test_arb",
         parameters={"N": 8}, seeds=[1, 2]),
    dict(name="common_ram_sp", toplevel="ysr_ram_sp", filelist="rtl/common.f", test_module="test_ram",
         parameters={"Depth": 192, "Width": 32}, seeds=[1]),
    dict(name="common_ram_1r1w", toplevel="ysr_ram_1r1w", filelist="rtl/common.f", test_module="test_ram",
         parameters={"Depth": 100, "Width": 16}, seeds=[1]),
    dict(name="common_sync", toplevel="ysr_sync", filelist="rtl/common.f", test_module="test_sync",
         seeds=[1, 2]),
]
