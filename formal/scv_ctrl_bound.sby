# Sequencer returns to SEARCH or TRACK within a bound (PDR, unbounded, small build, timeouts divided by 1024)
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSCV_SMALL -DSYNTHESIS scv_pkg.sv scv_ctrl_loops_pkg.sv scv_ctrl_tps.sv scv_ctrl_loops_alu.sv scv_ctrl_loops.sv scv_ctrl_window.sv scv_ctrl_limits.sv scv_ctrl_watch.sv scv_ctrl_lock.sv scv_ctrl_acq_count.sv scv_ctrl_deliver.sv scv_ctrl_seq.sv scv_ctrl.sv scv_ctrl_bound_fv.sv --top scv_ctrl_bound_fv
prep -top scv_ctrl_bound_fv

[files]
../rtl/pkg/scv_pkg.sv
../rtl/ctrl/scv_ctrl_loops_pkg.sv
../rtl/ctrl/scv_ctrl_tps.sv
../rtl/ctrl/scv_ctrl_loops_alu.sv
../rtl/ctrl/scv_ctrl_loops.sv
../rtl/ctrl/scv_ctrl_window.sv
../rtl/ctrl/scv_ctrl_limits.sv
../rtl/ctrl/scv_ctrl_watch.sv
../rtl/ctrl/scv_ctrl_lock.sv
../rtl/ctrl/scv_ctrl_acq_count.sv
../rtl/ctrl/scv_ctrl_deliver.sv
../rtl/ctrl/scv_ctrl_seq.sv
../rtl/ctrl/scv_ctrl.sv
scv_ctrl_bound_fv.sv
