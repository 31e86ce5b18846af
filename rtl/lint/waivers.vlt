`verilator_config
// Package constants serve both the shipped and the small build, so some are unused in each
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/scv_pkg.sv"
// The last stage of a reset synchronizer drives asynchronous resets by design
lint_off -rule SYNCASYNCNET -file "*rtl/wrap/scv_rst_sync.sv"
