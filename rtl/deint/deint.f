rtl/deint/scv_deint_bitperm.sv
rtl/deint/scv_deint_read.sv
rtl/deint/scv_deint_port.sv
rtl/deint/scv_deint_outbuf.sv
rtl/deint/scv_deint.sv
