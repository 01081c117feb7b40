[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top ysr_formal_rf_ingress ysr_pkg.sv ysr_ram_sp.sv ysr_rf_store.sv ysr_rf_ingress.sv ysr_formal_ingress_check.sv ysr_formal_rf_ingress.sv
prep -top ysr_formal_rf_ingress

[files]
rtl/ysr_pkg.sv
rtl/ysr_ram_sp.sv
rtl/ysr_rf_store.sv
rtl/ysr_rf_ingress.sv
formal/ysr_formal_ingress_check.sv
formal/ysr_formal_rf_ingress.sv
