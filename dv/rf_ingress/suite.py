SUITES = [
    dict(name="rf_ingress", toplevel="ysr_rf_ingress_tb", filelist="dv/rf_ingress/harness.f",
         test_module="test_rf_ingress", seeds=[1, 2, 3],
         timeout_minutes=15),
]
