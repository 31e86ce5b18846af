rtl/pkg/scv_sine_pkg.sv
rtl/refill/scv_refill_pkg.sv
rtl/refill/scv_refill_list.sv
rtl/refill/scv_refill_decide.sv
rtl/refill/scv_refill_table.sv
rtl/refill/scv_refill_lane.sv
rtl/refill/scv_refill.sv
