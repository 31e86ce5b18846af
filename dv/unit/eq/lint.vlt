`verilator_config
// The package holds constants for every unit, so most are unused in a single-unit lint
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/scv_pkg.sv"
