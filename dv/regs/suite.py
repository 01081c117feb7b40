SUITES = [
    dict(name="regs", toplevel="ysr_regs_tb", filelist="dv/regs/regs_tb.f", test_module="test_regs",
         seeds=[1, 2], timeout_minutes=10),
]
