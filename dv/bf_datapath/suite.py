SUITES = [
    dict(name="bf_datapath", toplevel="ysr_bf_datapath", filelist="rtl/bf_datapath.f",
         test_module="test_bf_datapath", seeds=[1], timeout_minutes=10),
]
