rtl/wrap/scv_afifo.sv
rtl/front/scv_front_branch.sv
rtl/front/scv_front_agc.sv
rtl/front/scv_front.sv
