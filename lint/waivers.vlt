`verilator_config

// the reset also gates valid and ready at the ports and disables the assertions, which Verilator reads as a synchronous use
lint_off -rule SYNCASYNCNET

// the packages carry widths and types for every unit, so any one build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*/ysr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ysr_svd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ysr_regmap_pkg.sv"

