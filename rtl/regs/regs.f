rtl/regs/scv_regs_table.sv
rtl/regs/scv_regs.sv
