SUITES = [
    dict(name="compound", toplevel="ysr_compound", filelist="rtl/compound.f", test_module="test_compound",
         seeds=[1, 2], timeout_minutes=10),
    # built without assertion checking, so that a bank collision runs on and shows in the frame
    dict(name="compound_conflict", toplevel="ysr_compound", filelist="rtl/compound.f",
         test_module="test_compound_conflict", build_args=["--no-assert"], seeds=[1], timeout_minutes=5),
]
