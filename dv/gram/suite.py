SUITES = [
    dict(name="svd_gram", toplevel="ysr_gram", filelist="rtl/svd.f", test_module="test_gram",
         seeds=[1], timeout_minutes=10),
    dict(name="svd_mac", toplevel="ysr_mac_array", filelist="rtl/svd.f", test_module="test_mac_array",
         seeds=[1], timeout_minutes=10),
]
