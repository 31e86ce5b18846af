rtl/pkg/scv_sine_pkg.sv
rtl/r2c/scv_r2c_tables_pkg.sv
rtl/r2c/scv_r2c_mixer.sv
rtl/r2c/scv_r2c_fir.sv
rtl/r2c/scv_r2c_notch.sv
rtl/r2c/scv_r2c_level.sv
rtl/r2c/scv_r2c_blank.sv
rtl/r2c/scv_r2c.sv
