`verilator_config
// Shared constants serve every unit, so most are unused when one unit is linted
lint_off -rule UNUSEDPARAM -file "*scv_pkg.sv"
// rst_n also disables the concurrent assertions, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
