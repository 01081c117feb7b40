-f rtl/jacobi.f
dv/jacobi/ysr_eigensolver_harness.sv
