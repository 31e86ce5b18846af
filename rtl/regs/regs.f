rtl/regs/scv_regs_pkg.sv
rtl/regs/scv_regs_decode.sv
rtl/regs/scv_regs_config.sv
rtl/regs/scv_regs_stats.sv
rtl/regs/scv_regs_table.sv
rtl/regs/scv_regs.sv
