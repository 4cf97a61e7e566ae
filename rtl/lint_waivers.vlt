`verilator_config

// package constants serve every unit, and no single build reads all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/*/bt_*_pkg.sv"

// the job queue's fetch notification is observed by its own bench, and nothing in the block needs it
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/bt_top.sv" -match "*o_fetch_*"
