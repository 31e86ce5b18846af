rtl/chest/scv_fi_coeff_pkg.sv
rtl/pkg/scv_sine_pkg.sv
rtl/chest/scv_ch_pilot_store.sv
rtl/chest/scv_ch_fir.sv
rtl/chest/scv_ch_fi.sv
rtl/chest/scv_ch_rotate.sv
rtl/chest/scv_ch_pdp.sv
rtl/chest/scv_ch_cir.sv
rtl/chest/scv_ch_delay.sv
rtl/chest/scv_ch_out.sv
rtl/chest/scv_chest.sv
