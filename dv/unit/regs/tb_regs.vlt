`verilator_config
// The testbench forces one statistic close to saturation, which Verilator sees as a second driver
lint_off -rule MULTIDRIVEN -file "*/rtl/regs/scv_regs_stats.sv" -match "*stat_q*"
