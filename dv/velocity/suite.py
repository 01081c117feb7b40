SUITES = [
    dict(name="svd_velocity", toplevel="ysr_pd_velocity", filelist="rtl/svd.f", test_module="test_velocity",
         seeds=[1], timeout_minutes=20),
    dict(name="svd_cordic", toplevel="ysr_cordic", filelist="rtl/svd.f", test_module="test_cordic", seeds=[1],
         timeout_minutes=10),
]
