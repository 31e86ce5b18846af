`verilator_config
// Package constants serve both the shipped and the small build, so some are unused in each
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/scv_pkg.sv"
