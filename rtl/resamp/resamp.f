rtl/pkg/scv_sine_pkg.sv
rtl/resamp/scv_resamp_tables_pkg.sv
rtl/resamp/scv_resamp_branch.sv
rtl/resamp/scv_resamp.sv
