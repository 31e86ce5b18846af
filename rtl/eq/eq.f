rtl/eq/scv_eq_seed_pkg.sv
rtl/eq/scv_eq_noise_pkg.sv
rtl/eq/scv_eq_recip.sv
rtl/eq/scv_eq_noise.sv
rtl/eq/scv_eq_weight.sv
rtl/eq/scv_eq_mon.sv
rtl/eq/scv_eq.sv
