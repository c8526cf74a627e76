`verilator_config
// package constants are shared by every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*mdn_pkg.sv"
