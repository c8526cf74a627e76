`verilator_config
// package constants are shared, and no single build (such as the formal-size subchannel) uses them all
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
// each synchronized reset is also sampled as data by the other domain's reset-crossing synchronizer
lint_off -rule SYNCASYNCNET -file "*mdn_reset_sync.sv"
