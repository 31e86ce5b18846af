rtl/ctrl/scv_ctrl_loops_pkg.sv
rtl/ctrl/scv_ctrl_tps.sv
rtl/ctrl/scv_ctrl_loops_alu.sv
rtl/ctrl/scv_ctrl_loops.sv
rtl/ctrl/scv_ctrl_window.sv
rtl/ctrl/scv_ctrl_limits.sv
rtl/ctrl/scv_ctrl_watch.sv
rtl/ctrl/scv_ctrl_lock.sv
rtl/ctrl/scv_ctrl_acq_count.sv
rtl/ctrl/scv_ctrl_deliver.sv
rtl/ctrl/scv_ctrl_seq.sv
rtl/ctrl/scv_ctrl.sv
