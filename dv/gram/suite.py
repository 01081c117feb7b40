SUITES = [
    dict(name="svd_gram", toplevel="ysr_gram", filelist="rtl/svd.f", test_module="test_gram",
         seeds=[1], timeout_minutes=10),
]
