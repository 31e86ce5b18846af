rtl/ctrl/scv_ctrl_tps.sv
rtl/ctrl/scv_ctrl_loops.sv
rtl/ctrl/scv_ctrl_window.sv
rtl/ctrl/scv_ctrl.sv
