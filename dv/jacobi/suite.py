SUITES = [
    dict(name="jacobi", toplevel="ysr_eigensolver_harness", filelist="dv/jacobi/eigensolver_harness.f",
         test_module="test_jacobi", parameters={"RotLanes": 16}, seeds=[1], timeout_minutes=20),
    dict(name="jacobi_lanes4", toplevel="ysr_eigensolver_harness", filelist="dv/jacobi/eigensolver_harness.f",
         test_module="test_jacobi", parameters={"RotLanes": 4}, seeds=[1], timeout_minutes=30),
    dict(name="jacobi_hold", toplevel="ysr_eigensolver_harness", filelist="dv/jacobi/eigensolver_harness.f",
         test_module="test_jacobi_hold", parameters={"RotLanes": 16}, seeds=[1], timeout_minutes=20),
    dict(name="jacobi_fp", toplevel="ysr_fp_harness", filelist="dv/jacobi/fp_harness.f",
         test_module="test_fp_cells", seeds=[1], timeout_minutes=5),
    dict(name="jacobi_slow", toplevel="ysr_eigensolver", filelist="rtl/jacobi.f", test_module="test_jacobi_slow",
         seeds=[1], slow=True, timeout_minutes=120),
]
