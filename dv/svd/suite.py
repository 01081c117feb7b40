SUITES = [
    dict(name="svd", toplevel="ysr_svd_harness", filelist="dv/svd/harness.f", test_module="test_svd",
         seeds=[1], timeout_minutes=20),
    dict(name="svd_fairness", toplevel="ysr_svd_harness", filelist="dv/svd/harness.f",
         test_module="test_svd_fairness", seeds=[1], timeout_minutes=20),
    dict(name="svd_filtered", toplevel="ysr_svd_harness", filelist="dv/svd/harness.f",
         test_module="test_svd_filtered", seeds=[1], timeout_minutes=30,
         known_failures=["FilteredSmallGridTest"]),
    dict(name="svd_cutoff_smoke", toplevel="ysr_svd_harness", filelist="dv/svd/harness.f",
         test_module="test_svd_cutoff_smoke", seeds=[1], timeout_minutes=20),
    dict(name="svd_pd", toplevel="ysr_pd", filelist="rtl/svd.f", test_module="test_pd", seeds=[1],
         timeout_minutes=10),
]
