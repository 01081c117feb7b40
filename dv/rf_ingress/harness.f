-f rtl/rf_ingress.f
dv/rf_ingress/ysr_rf_ingress_tb.sv
