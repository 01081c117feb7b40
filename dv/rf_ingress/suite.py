SUITES = [
    dict(name="rf_ingress", toplevel="ysr_rf_ingress_tb", filelist="dv/rf_ingress/harness.f",
         test_module="test_rf_ingress", seeds=[1, 2, 3],
         timeout_minutes=15),
    dict(name="acq_handover", toplevel="ysr_acq_handover_tb", filelist="dv/rf_ingress/handover.f",
         test_module="test_acq_handover", seeds=[1, 2], timeout_minutes=10),
]
