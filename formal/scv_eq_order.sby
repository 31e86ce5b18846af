# Cells leave eq once, in order, with their symbol tag (small build)
# free, fill, cover: chest and eq together, bounded from reset. free lets the restart flag take
# any value (a restart discards the symbols chest holds, like a flush), fill raises it only on the
# first symbol after reset or a flush.
# eq: eq alone, unbounded by k-induction, so the order at the chest output carries through.
# refill: refill alone from reset, bounded, with cell values tied to zero and free blank records.
#
# The chain composes per unit. Each unit is checked against a free environment that only holds
# an offered beat until it is taken, and a free watched cell shows that the n-th cell out is the
# n-th cell in with its header and tag, so every unit's output is a prefix of its input. Chest
# may drop whole symbols on a flush or a restart, and its tasks check that it does so only
# symbol by symbol. Refill also proves that it holds its own offered beat, which is what the eq
# task assumes. Prefixes compose, so at the eq output every symbol chest lets go appears whole,
# in order and with its tag, within the weakest bound of the units on the way.
[tasks]
free
fill
cover
eq
refill

[options]
free: mode bmc
free: depth 56
fill: mode bmc
fill: depth 60
cover: mode cover
cover: depth 58
eq: mode prove
eq: depth 26
refill: mode bmc
refill: depth 14

[engines]
free: abc bmc3
fill: abc bmc3
cover: smtbmc yices
eq: smtbmc bitwuzla
refill: smtbmc bitwuzla

[script]
free: read_slang -DSCV_SMALL -DSYNTHESIS -G RESTART_ANY=1 rtl/pkg/scv_pkg.sv rtl/wrap/scv_ram_sp.sv rtl/wrap/scv_rom.sv rtl/wrap/scv_fifo.sv -f rtl/chest/chest.f -f rtl/eq/eq.f scv_eq_order_watch.sv scv_eq_order_fv.sv --top scv_eq_order_fv
fill: read_slang -DSCV_SMALL -DSYNTHESIS -G RESTART_ANY=0 rtl/pkg/scv_pkg.sv rtl/wrap/scv_ram_sp.sv rtl/wrap/scv_rom.sv rtl/wrap/scv_fifo.sv -f rtl/chest/chest.f -f rtl/eq/eq.f scv_eq_order_watch.sv scv_eq_order_fv.sv --top scv_eq_order_fv
cover: read_slang -DSCV_SMALL -DSYNTHESIS -G RESTART_ANY=0 rtl/pkg/scv_pkg.sv rtl/wrap/scv_ram_sp.sv rtl/wrap/scv_rom.sv rtl/wrap/scv_fifo.sv -f rtl/chest/chest.f -f rtl/eq/eq.f scv_eq_order_watch.sv scv_eq_order_fv.sv --top scv_eq_order_fv
eq: read_slang -DSCV_SMALL -DSYNTHESIS rtl/pkg/scv_pkg.sv rtl/wrap/scv_ram_sp.sv rtl/wrap/scv_rom.sv rtl/wrap/scv_fifo.sv -f rtl/eq/eq.f scv_eq_order_eq_fv.sv --top scv_eq_order_eq_fv
free: prep -top scv_eq_order_fv
fill: prep -top scv_eq_order_fv
cover: prep -top scv_eq_order_fv
eq: prep -top scv_eq_order_eq_fv
refill: read_slang -DSCV_SMALL -DSYNTHESIS rtl/pkg/scv_pkg.sv rtl/wrap/scv_ram_sp.sv rtl/wrap/scv_rom.sv rtl/wrap/scv_fifo.sv rtl/wrap/scv_ram_1r1w.sv -f rtl/refill/refill.f scv_eq_order_refill_fv.sv --top scv_eq_order_refill_fv
refill: prep -top scv_eq_order_refill_fv
~refill: memory_map
opt -fast
splitcells
opt_clean
opt_dff
opt_clean

[files]
rtl ../rtl
scv_eq_order_watch.sv
scv_eq_order_fv.sv
scv_eq_order_eq_fv.sv
scv_eq_order_refill_fv.sv
