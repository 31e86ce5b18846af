# Active configuration changes only on the boundary strobe (k-induction at depth 8, unbounded, small build)
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSCV_SMALL -DSYNTHESIS scv_pkg.sv scv_regs_pkg.sv scv_regs_decode.sv scv_regs_config.sv scv_regs_stats.sv scv_regs_table.sv scv_regs.sv scv_regs_cfg_fv.sv --top scv_regs_cfg_fv
prep -top scv_regs_cfg_fv

[files]
../rtl/pkg/scv_pkg.sv
../rtl/regs/scv_regs_pkg.sv
../rtl/regs/scv_regs_decode.sv
../rtl/regs/scv_regs_config.sv
../rtl/regs/scv_regs_stats.sv
../rtl/regs/scv_regs_table.sv
../rtl/regs/scv_regs.sv
scv_regs_cfg_fv.sv
