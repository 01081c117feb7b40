SUITES = [
    dict(name="svd_cutoff", toplevel="ysr_pd_cutoff", filelist="rtl/svd.f", test_module="test_cutoff_unit",
         seeds=[1], timeout_minutes=20, known_failures=[]),
]
