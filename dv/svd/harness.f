-f rtl/svd.f
dv/svd/ysr_svd_harness.sv
