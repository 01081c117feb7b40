rtl/ysr_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_rf_store.sv
rtl/ysr_rf_ingress.sv
