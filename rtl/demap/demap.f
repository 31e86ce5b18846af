rtl/demap/scv_demap_log_pkg.sv
rtl/demap/scv_demap_mer.sv
rtl/demap/scv_demap.sv
