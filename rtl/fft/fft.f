rtl/fft/scv_fft_twiddle_pkg.sv
rtl/fft/scv_fft_pkg.sv
rtl/fft/scv_fft_twiddle.sv
rtl/fft/scv_fft_bfly.sv
rtl/fft/scv_fft_engine.sv
rtl/fft/scv_fft_framer.sv
rtl/fft/scv_fft_blank.sv
rtl/fft/scv_fft.sv
