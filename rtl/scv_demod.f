rtl/pkg/scv_pkg.sv
rtl/wrap/scv_ram_sp.sv
rtl/wrap/scv_ram_1r1w.sv
rtl/wrap/scv_rom.sv
rtl/wrap/scv_sync.sv
rtl/wrap/scv_rst_sync.sv
rtl/wrap/scv_fifo.sv
-f rtl/front/front.f
-f rtl/r2c/r2c.f
-f rtl/resamp/resamp.f
-f rtl/presync/presync.f
-f rtl/fft/fft.f
-f rtl/postsync/postsync.f
-f rtl/chest/chest.f
-f rtl/refill/refill.f
-f rtl/eq/eq.f
-f rtl/demap/demap.f
-f rtl/deint/deint.f
-f rtl/ctrl/ctrl.f
-f rtl/regs/regs.f
rtl/top/scv_demod_checks.sv
rtl/top/scv_demod.sv
