`verilator_config

// package constants serve every unit, and no single build reads all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/*/bt_*_pkg.sv"
