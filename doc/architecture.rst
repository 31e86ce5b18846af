Architecture
============

Suceava-OFDM demodulates two antenna branches of a DVB-T-class signal. Each
branch has its own time-domain front end, running on a sample stream that can
never be stopped. From the FFT onwards the work is done symbol by symbol in
units that both branches share, and the branches meet per carrier in the
maximal-ratio combiner. The design follows the chain of "A COFDM demodulator
front end" (BBC Research and Development with LSI Logic), sections on
synchronisation, channel estimation and the architecture, and takes its loop
practice from the 64-QAM cable baseband transceiver paper, sections on carrier
and timing recovery.

.. code-block:: text

   ADC b0,b1 -> front -> r2c -> resamp -+-> presync ---------------------+
                (both)  (per branch)    |                                v
                                        +-> fft (framer, buffers)      ctrl <-> regs <-> APB4
                                             |                           ^
                         pilot pass, drain   v                           |
                    postsync -> chest -> eq -> demap -> deint -> AXIS HP, LP
                                 |        \-> AXIS monitor (cells, CSI)
                                 +-> fft (inverse transform for the CIR)

Clocks and rates
----------------

The ADC domain (``clk_adc``, 128/7 MHz) holds only capture, clip detection and
the write side of the crossing FIFO. Everything else runs on ``clk`` at 46 x
64/7 MHz (420.571 MHz, 2.378 ns), so one elementary OFDM sample is exactly 46
cycles. We fold multipliers over these cycles rather than building parallel
datapaths.

.. list-table::
   :header-rows: 1

   * - point in the chain
     - rate per branch
     - cycles per sample
   * - after the crossing FIFO
     - 128/7 MHz
     - 23 on average, at least 16 between pops
   * - after the channel filter
     - 128/7 MHz complex (two polyphase outputs per decimated input)
     - 23 on average
   * - after the resampler
     - 64/7 MHz +-200 ppm
     - 46 on average, at least 16 between outputs
   * - frequency domain
     - one carrier of both branches every 4 cycles
     - 27,300 cycles for an 8K symbol

At the slow ASAP7 corner a 16 x 16 multiply takes 1.5 ns and a 32-bit add
1.1 ns, so a pipeline stage holds at most one of them plus a multiplexer, and
every RAM macro output is registered before logic uses it. The RAM wrapper
gives a fixed read latency of two cycles for that reason. Its simulation model
drives unknown (in Verilator, random) data in every other cycle, as the macro
may, so a user that samples late fails in simulation.

The crossing FIFO carries both branches of one ADC sample in one word, so the
branches stay sample-aligned by construction. It is reset as a whole from
either reset with a two-way handshake, so neither side can see a pointer jump.
After an ADC-domain reset the processing side then raises a gap event.

Time domain
-----------

``scv_front`` removes DC, corrects I/Q imbalance for zero-IF input, measures
the level for the digital AGC that drives the tuner gain word, counts clips and
blanks impulses. The blanker tracks the signal envelope and zeroes a run of
samples around every sample that stands above a multiple of it and is
confirmed by another one close behind, and the blank flag travels with the sample down to the
framer, which counts blanked samples per symbol into the tag. Each blanked
ADC-rate instant also keeps its position on the resampled grid (the
half-sample plus the Farrow fraction, in 1/64 of a sample) and, at low IF,
the total mixing phase at that instant, and the framer hands the list of each
window to the impulse refill. The AGC holds its
word once the level is within 1/16 of the target power and releases it only
after two blocks in a row miss by more than 1/4, so the tuner gain does not
move inside FFT windows.

``scv_r2c`` mixes by fs/4 at low IF (or not at all at zero IF) plus the coarse
frequency from ctrl, decimates by two with a halfband filter, and then runs the
channel filter as an interpolator that delivers both polyphase outputs. The
output is therefore oversampled by two. We need that because a cubic Farrow
interpolator at the OFDM rate would put the band edge at 0.42 fs, where its
gain swings by more than half with the fractional delay. On the 2x stream the
edge sits at 0.21 fs, where the ripple stays under 0.1 dB. Three adaptive
notches remove narrowband co-channel carriers, and a slow level normalization
after the filter keeps a strong adjacent channel from stealing FFT range. It
puts each component near 2^11 RMS, the level that the postsync rescale assumes.

Inside r2c, every multiplier is folded over the cycles between samples. The
halfband and the channel filter are folded symmetric FIRs: each step adds the
two samples of a tap pair and takes one multiply per component, so the halfband
needs 23 steps per output and the channel filter 35 steps for both polyphase
outputs at once. Each delay line is held twice in a 128-word register-file
macro (one read port per copy), because a step reads both samples of its pair.
The RAM address, data and enables come from flops, and a job's step tags
follow the two-cycle read.

The three notches share one datapath with two multipliers and one sine table.
Every sample that leaves the channel filter starts the same 16-cycle schedule,
which fits because the filter delivers its two outputs at least 16 cycles
apart. In the first three cycles we form the errors of notch 0, 1 and 2 in
turn, where the input of notch k+1 is the error of notch k if that notch is
locked and its input otherwise. The multipliers then take the three gradient
products, the three fine-angle corrections of exp(j theta), and finally the
products a (x - rho e) that the next sample needs. Theta therefore enters the
filter one sample late, which is harmless at the step sizes used. The table
is read with 12 bits of theta, and a first-order correction with the remaining
bits keeps the angle error below 2e-5 rad. Without it the notch zero could sit
8e-4 rad off the carrier, a fifth of the pole's distance from the unit circle
(2^-8), and the suppression would stop near 14 dB.

A later notch starts measuring its levels only once the notch before it has
locked. Until then both see the same carrier, so both would converge on one CW
and lock at the end of the settling time. The pole sits at 1 - 2^-8, which
keeps the 3 dB width of the dip at about 11 kHz on each side of the carrier,
so fewer carriers next to a CW are lost.

At low IF a real ADC folds an adjacent channel onto the wanted band, where no
digital filter can reach it, so the tuner's IF filter must reject adjacent
channels in that case. The testbench tuner model carries such a filter.

``scv_resamp`` interpolates both branches with one shared timing NCO (+-200
ppm), applies the fine frequency correction of the tracking loop, and stamps
every output with the resampled-sample index. This index is the time base for
everything later: presync peaks, window starts and window moves are all
expressed in it.

``scv_presync`` correlates each branch with itself at lags 2048 and 8192 on sign
bits, with a blank bit per sample so that a blanked sample contributes nothing.
One 8192-deep line per branch gives both lags, and running sums over the four
guard lengths come from taps of one product delay line whose words hold the
products of both lags, so the short 2K line rides in the spare bits of the 8K
line's macro. That keeps its memory at 40 kbit per branch. The product line
keeps each branch's products, so the running sums are kept per branch, and a
weighted sum per hypothesis feeds its peak tracker. Once per block of about
a symbol, ``scv_presync_weight`` reads each branch's correlation over the 1/32
guard where the branches together peak and sets weights from the weaker
branch's share. A dead antenna then gets weight zero, and its noise, which its
AGC raises to the same level as a live branch, no longer dilutes the plateau.
The eight peak trackers share one multiplier, each using it in its own cycle
after a window closes, and report together. Each tracker is only as wide as its guard needs,
because a running sum never exceeds the number of branches times the guard
length. In blind mode the 2K hypotheses are decided
first, from peaks that repeat at the 2K period, so a 2K signal never waits for
the 8K line to fill. The angle of the weighted correlation gives the
fractional frequency, and during tracking presync keeps reporting the leading
and trailing edges of the correlation plateau, whose middle tells chest where
the path span lies.

FFT and symbol schedule
-----------------------

The framer counts the resampled-sample index against the window start and
symbol length that ctrl programs and writes each window into the collect
buffer of its branch. Each branch has two buffers of 8192 words in four banks,
where the bank is the sum of the base-4 address digits modulo 4, which keeps
every radix-4 butterfly access conflict-free. At the end of a window the two
buffers of a branch swap roles, so no copy is made. A small aux buffer of 4096
words serves the inverse transform for the channel impulse response.

The engine does one radix-4 butterfly every two cycles (single-port banks, four
reads and four writes), with a final radix-2 pass for odd powers of two, 18-bit
I and Q, and a block exponent per pass. Because a butterfly owns two cycles, six
multipliers form its twelve twiddle partial products, half in each cycle. Per symbol it runs the forward
transform of each branch, then the pilot pass and the combined drain read the
result, and the CIR transform runs when the engine is free.

.. list-table::
   :header-rows: 1

   * - work per symbol at 8K, guard 1/32
     - cycles (estimate)
   * - two forward 8K transforms
     - 59,000
   * - two pilot passes over 177 continual pilots
     - 1,000
   * - combined drain, 6817 carriers x 4
     - 27,300
   * - CIR inverse transform, 4096 points
     - 12,500
   * - total, against a symbol period of 388,608
     - about 100,000 (26 %)

The limit is 85 % of the symbol period. If a collect buffer is still busy when
its branch needs it, the new symbol is dropped whole and counted, so nothing
downstream ever sees part of a symbol.

The framer also takes the per-symbol snapshot of the configuration into the
symbol tag at each window start, and its boundary strobe is the only moment at
which the active configuration changes. While no window is being framed it
still issues a strobe every 4096 cycles, so a commit made during a search is
never stuck.

Frequency domain
----------------

From the drain onwards the units pass cells over valid/ready streams. Each cell
carries its carrier index, its kind from the carrier map and the symbol tag.
Backpressure may pause the drain, whose data waits in the FFT buffers, but it
never reaches the time domain.

``scv_postsync`` first walks the continual-pilot list (the pilot pass) so that
CPE, residual frequency and the sampling-offset slope are known before any cell
leaves. It rotates each pilot by the same timing ramp that the drain applies
and keeps the stored pilots of the previous symbol in that frame, so a window
move never looks like a phase jump. During acquisition the same pass runs the
integer-offset correlation over 259 shifts, summing the differential products
in sub-bands of at most 1024 carriers and adding the magnitudes, because a
200 ppm clock offset turns the product phase by a whole turn across an 8K band.
The offset found is applied at once as a carrier-index shift in the drain of
that symbol, but only when its peak reaches three times the mean over all
shifts, so an offset outside the window is not mistaken for one inside. The
phase slope and the CPE read 0 for a symbol whose previous symbol was read at
another offset, because their pilots do not belong together. The pilot sums
turn with the phase at the centroid of the pilot list, which rarely sits at the
band centre, so we take the slope's share at the centroid off every reported
CPE (Interface specification, "Frequency and timing loops"). The centroid comes
from the pilots the pass actually reads, so a firmware-loaded list needs no
constant.

``scv_chest`` keeps a three-symbol data delay per branch. We take the one-symbol
wait that CPE needs in the FFT buffer, which holds the symbol anyway, and write
the symbol into the delay already corrected, so the first slot of the delay is
also the CPE delay. During the drain of symbol m the scattered pilots of m go
into the pilot store, the data of m into the delay, and symbol m-3 comes out,
with its read side lagging by the half-length of the frequency interpolator. A
short FIFO holds the cells of m until the read side has passed their address,
because m and m-3 share a slot.

Every RAM in chest (data delay, pilot store and power-delay profile) takes its
enable, write enable, address and write data from flops, so the same-slot
compare and the address multiplexers end in a register one cycle before the
macro pins. In the pilot store this places the interpolation read, the update
read and the write of the previous beat's update in cycles 1, 2 and 3 of each
four-cycle beat. The delay does not store the carrier index, because the drain delivers
carriers 0 to K-1 in order, so a cell's index in its symbol is its carrier (an
assertion checks this). While a symbol is written into the delay, chest keeps the
index of its last data cell, and the cell read out at that index carries
``last_data``, so the demapper knows that the symbol's data has ended without
waiting for the next symbol. At a flush chest keeps the count of the newest
window that the framer has started. A window up to that count that arrives
later was framed before the flush, and chest skips it whole, whether it is
deliverable or not. After a disable no later window would push it out of the
delay, and it would keep the tables of its mode protected until the next
acquisition.

Temporal interpolation is linear between the two pilots around each carrier of
the every-third-carrier grid, with one-sided use of a single pilot right after
acquisition or when a transient symbol kept its pilots out. That hold lasts at
most seven symbols, and the store clears an entry at the update read once it
is ten symbols old, so the 8-bit count stamps stay within a few symbols of the
present and cannot alias. A gap of more than eight counts between stored
symbols restarts the fill for the same reason. The store flags every held
estimate, and the impulse response of a grid with a held estimate stays out
of a profile that already holds a complete grid, because a quarter of the
grid from another symbol puts images of each path N/12 samples to either
side. A symbol whose tag starts a new pilot-store fill (after
acquisition or a tuner step) discards the symbols still held in the delay, as a
flush from ctrl does, because their interpolation would mix pilots from before
and after the change. Cells already read out of the delay still leave, so a
discarded symbol can end early but never leaves out of order.

Frequency interpolation is a 16-tap FIR across the grid with four coefficient
sets chosen by the measured delay spread. Before frequency interpolation the
grid is rotated by the middle of the measured path span and the estimates are
rotated back afterwards, so each set only has to pass a span around delay
zero. Near the two ends of the grid the tap window stops at the edge and each
carrier there has its own coefficient row, so no pilot is mirrored. The FIR of
each branch takes four taps per cycle, so a cell still takes one four-cycle
beat. The rows come from ``scripts/gen_chest_coeffs.py``, which also writes
the model's copy of the tables.

The CIR is formed from the temporally interpolated grid of one branch, before
frequency interpolation, so every delay up to Tu/3 stays visible whichever set
is active. The power of each response is averaged into a circular profile of
N/3 samples in the reference frame, which the ramp keeps still across window
moves, and the average restarts only with a new pilot-store fill, a flush or
a mode change. Because the grid repeats the CIR every N/3 samples, two paths d
apart look like two paths N/3 - d apart. Chest forms two placements of the
N/3 interval, after the two largest gaps between paths, and keeps the one
whose power-weighted centre lies nearer the middle of presync's plateau. The
weighting keeps the right placement when one of two paths has faded, because
the plateau middle then moves towards the strong path. The plateau
belongs to a symbol some periods after the one whose grid is transformed, so
chest subtracts the symbol's window-start index, brings the difference into
one symbol period by whole periods while the grid is captured, then adds the
window offset to land in the reference frame. From the chosen interval it
derives the first path, the delay spread and an absolute window target, which
moves only by more than N/512 samples and which ctrl approaches one bounded
step per symbol.

``scv_refill`` sits between chest and eq and repairs symbols whose window held
blanked samples. Blanking removes a share of the signal that spreads over every
carrier, and both antennas see the same impulse, so combining cannot remove it.
The refill decides every data cell from the combined cell without a division,
takes pilots at their known values, and rebuilds the signal of each branch at
each blanked instant from those decisions and the channel estimate (with the
mirror term at low IF, because zeroing a real sample removes x + x* exp(-j 2
phi)). It holds the symbol in a one-symbol buffer meanwhile, and a second pass
over the buffer adds the transform of the rebuilt samples to every cell. A
symbol without blanked instants passes straight through, so the unit adds
latency only while impulses arrive. The cycle budget and the latency are
given in the interface specification, section Impulse refill.

The work is spread over three lanes. Each lane keeps a ring of 22 instants in
a small register file addressed by slot, and every instant passes the lane's
complex multiplier once per trip of the ring, one trip per carrier. While a
symbol is worked on the ring turns every cycle, and a trip whose carrier is
not ready yet (no decided cell, or no room at the output) simply does no
work, so waiting costs a whole trip of 22 cycles. The complex product takes
three real multipliers, ac, bs and (a + b)(c + s), which is exact in integers.
We keep the twiddles in a second register file per lane that holds the first
octant of the shared quarter-wave sine table, each sine beside the sine of
its mirror index, so one read gives both the sine and the cosine. Every
instant carries the table address of its present phase, so the table is
addressed straight from the ring's read register. The tables are filled
after every reset by ``scv_refill_table``, which rebuilds the sine package
from its second differences (always -1, 0 or +1) and writes all three lanes
at once. A symbol to be corrected waits until the fill is done, about 520
cycles after a reset, and a symbol that passes through does not wait.

The ring takes only one decided cell per trip, so ``scv_refill_decide`` works
one cell at a time on four shared 12x12 multipliers (conj(H) Y of each
branch, then abs(H)\ :sup:`2` of both, then H X of each branch), and the
first pass spaces its buffer reads by 12 cycles to match. In an 8K symbol,
for example, the decision is busy for 6817 x 12 = 81,804 of the 149,974
cycles of the first pass.

``scv_eq`` combines the branches as sum(conj(H_b) Y_b / s_b) / sum(abs(H_b)^2 /
s_b) with reciprocals from a seed table and Newton iterations, and passes each
equalized cell with its CSI to the demapper and to the monitor FIFO. The noise
s_b of every carrier and branch is tracked across symbols in the log domain, in
one RAM word per carrier that is read when the cell enters and written back 21
cycles later. We measure it on data and TPS cells, never on pilots, whose
channel estimate is built from the pilot itself. Both branches are measured
against the decision of one of them, picked per cell from each branch's
residual against its own decision. The noise path therefore has two residual
datapaths. The first takes each branch against its own decision, and the
second, a cycle behind, against the other branch's, and the pick then selects
one of the two levels for each branch. The weights follow the branch levels,
and a carrier's own states only where they stand apart from the other
branch's (Interface specification, "Noise tracking"). Because the word is read
before the previous symbol's update of the same carrier may have landed, eq
takes no new symbol until the last one's states are written, and it takes no
cell in the cycle of a write-back, since the RAM is single-port. It takes at
most one cell every other cycle, half the drain's rate margin, so that a
cell's power and the symbol sum share one reciprocal a cycle apart, and the
two branches share each residual datapath.
``scv_demap`` produces the soft bits and accumulates MER, closing each symbol on
the last-data flag that chest sets, and ``scv_deint``
undoes the symbol and bit interleaving from firmware tables, splits HP and LP
bits and holds a two-symbol output buffer. A symbol enters that buffer only if a
whole slot is free, otherwise it is dropped whole.

Control
-------

``scv_ctrl`` runs the sequencer: AGC settle, guard search, coarse timing and
fractional frequency, FFT start, integer frequency with scattered-pilot phase
and a first rate estimate from the same two symbols, pilot-store fill, lock and
tracking. Every waiting state has a timeout, and a failed attempt retries with
the integer window widened to +-129 carriers. Ctrl moves the integer offset
into the r2c NCO as soon as it is found. The step lands in the window being
collected during the search, which is held out anyway, so the pilot-store fill
starts on shifted samples and no delivered window meets a frequency step when
lock is declared later. The frequency and timing loops are
PI filters behind IIR pre-filters, updated once per symbol on one small shared
datapath. At the switch from acquisition to tracking each integrator is added
to its NCO base word and restarts from zero, so the correction does not jump.

When the tuner takes the frequency correction, the tuner needs time to
retune. After each step of ``afc_word`` the receiver discards symbols until
``CFG_TIMING.TUNER_SETTLE`` has expired, then measures the remaining offset and
restarts the pilot store before it delivers again.

``scv_regs`` holds the shadow and active configuration, the statistics and the
table access. Tables live in the units that read them (the carrier map and the
continual-pilot list in postsync, the permutations in deint), and the datapath
has priority on every table RAM. The APB side decodes each address in the
setup phase (``scv_regs_decode``) and answers registers from that registered
decode, so a register access has no wait state. The two configuration copies
sit in ``scv_regs_config``, the counters in ``scv_regs_stats`` and the table
handshake in ``scv_regs_table``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - memory
     - size
   * - FFT collect and compute buffers, 4 x 8192 x 39
     - 1,278 kbit
   * - FFT aux buffer, 4096 x 39
     - 160 kbit
   * - chest data delay, 3 symbols x 6817 cells of 53 bits (both branches,
       cell type, reference and grid bits), two cells per word in 15
       ``fakeram7_2048x39`` (1,198 kbit of macro)
     - 1,084 kbit
   * - chest pilot store, 2273 entries of 114 bits (two pilots of both
       branches with their symbol counts), in 3 ``fakeram7_2048x39`` and 4
       ``fakeram7_256x32`` (272 kbit of macro)
     - 259 kbit
   * - chest power-delay profile, 4096 x 16, two bins per word in one
       ``fakeram7_2048x39`` (80 kbit of macro)
     - 66 kbit
   * - eq noise tracking, 6817 x 29 (two 12-bit states and a 5-bit count)
     - 198 kbit
   * - refill one-symbol buffer, 6817 x 117 (cells and channel estimates of
       both branches) in 12 ``fakeram7_2048x39``, record queue 512 x 56,
       rings 3 x 22 x 134 in 9 ``fakeregfile_32x46``, twiddle tables 3 x 256
       x 64 in 6 ``fakeregfile_128x64``
     - 884 kbit
   * - deint double buffer and output buffer, 4 x 6048 x 24
     - 581 kbit
   * - presync, 2 x 40 kbit
     - 80 kbit
   * - postsync pilot and TPS stores
     - 51 kbit
   * - tables
     - 190 kbit

Every array over 4,096 bits maps onto ASAP7 fakeram macros through
``scv_ram_sp`` when ``SCV_ASAP7`` is defined. Smaller arrays stay as flops.

Implementation
--------------

Every unit is synthesized and laid out through the OpenROAD flow on ASAP7
from the one configuration and SDC in ``syn/``, and the RAM wrappers map
onto the PDK's fakeram and fakeregfile macros under ``SCV_ASAP7``.

Units in blocks
~~~~~~~~~~~~~~~

The memory of detailed routing limits the size of a layout. It grows with
the cell count, and r2c (47,000 cells) peaked at 14.6 GB, while deint whole (59,000)
ran out of memory in the first iteration. A unit that is too large is
therefore laid out in blocks. Each module listed for the unit in
``syn/blocks.mk`` is laid out once, with its own full flow, and placed as a
hard macro at every one of its instances. The unit itself, with those macros,
its RAMs and its own logic, is the last block (``<unit>_rest``).

.. list-table::
   :header-rows: 1

   * - unit
     - hard blocks (module, instances)
     - last block
   * - refill
     - ``scv_refill_lane``, the three ``g_lane[*].u_lane``
     - ``scv_refill_rest``: list, decision, symbol buffer, twiddle table,
       FIFOs and the sum over the lanes
   * - deint
     - ``scv_deint_bitperm`` (``u_bitperm``)
     - ``scv_deint_rest``: symbol permutation table, double buffer and
       output buffer in 16 RAM macros, the read side and the output buffer
       control
   * - fft
     - ``scv_fft_engine`` (``u_engine``)
     - ``scv_fft_rest``: framer, blanking, and the main and aux banks in 20
       RAM macros
   * - chest
     - ``scv_ch_cir`` (``u_cir``), ``scv_ch_fi`` (``u_fi``), ``scv_ch_rotate``
       (``u_rotate``)
     - ``scv_chest_rest``
   * - eq
     - ``scv_eq_noise`` (``u_noise``), ``scv_eq_recip`` (``u_recip``)
     - ``scv_eq_rest``
   * - postsync
     - ``scv_ps_datapath`` (``u_datapath``), ``scv_ps_vector`` (``u_vector``)
     - ``scv_postsync_rest``

The refill's lanes are identical, so the refill takes two layouts. The
modules listed for chest, eq and postsync are siblings in their unit, so
each is a macro of its own.

``make -C syn pnr-<unit>`` lays out a unit of this table in order. For each
listed module, ``pnr-block-<module>`` runs the flow to the end, writes the
abstract (a LEF, a liberty model for each corner and the GDS) and runs the
layout check. ``pnr-<unit>_rest`` then lays out the last block around the
abstracts and checks it. It reads them from the build folder, or from
another one given in ``SCV_BLOCK_HOME``.

A block routes on M2 to M6 only. Its abstract has the VDD and VSS pins on M6
and blocks M1 to M6 over the whole outline, so the last block runs power
stripes on M7 across the macro and drops vias onto those pins
(``syn/pdn_rest.tcl``). The M5 and M6 stripes of the last block stop at the
macro's halo. A refill lane, for example, is crossed by nine M7 stripes of
each supply net and gets 162 vias per net. The router gives no error for a
block pin without vias, so the layout check counts the vias of each supply
net that land on a pin layer inside each block's outline and fails if there
are none.

Before placement, ``make synth-<unit>_rest`` takes every listed module
through ``make synth-<module>`` (the module on its own, with the SDC's port
budgets) and writes an OpenSTA timing model of its netlist for each corner.
It then synthesizes the unit with those modules as black boxes and times it
through the models against the same SDC, so the paths between the unit's
logic and its macros are checked with the delays inside the macros. The
models carry no wire delay, and the layout replaces them with the abstracts.

A listed module is synthesized with its own parameter defaults, and the
parameters of its black-box instances are dropped from the unit's netlist,
because the Verilog reader of OpenSTA and OpenROAD does not take them on a
macro. ``make synth-<unit>_rest`` and ``make pnr-<unit>`` therefore refuse a
unit that sets a parameter on a listed module, and no unit does. A listed module takes its
widths as localparams, derived from the packages where they change with the
build, and its request types from ``scv_pkg``, so its macro matches its
instance in the shipped and in the small build. Where the parent needs one of
these values for its own logic (``TURN_BITS`` in chest, ``NOISE_STATE_W``,
``NUM_W``, ``DEN_W`` and ``SUM_W`` in eq, ``RAMP_W``, ``FRAC`` and ``VEC_W`` in
postsync), it keeps a copy of its own next to a comment. A wrong copy of a
width is caught at the port by ``make lint``, but ``FRAC`` in postsync only
scales the rescale shift and would not be.

Floorplan
~~~~~~~~~

Every layout uses the platform's tap cells and rows with one change. Row
segments narrower than 10 um (``SCV_ROW_MIN_WIDTH``) are removed when the
tap cells go in (``syn/tapcell.tcl``). Macro placement can leave a narrow
channel between two RAMs, and after the 2 um row halo on each side only a
sliver of a row remains there. Global placement still puts flops on such a
sliver, and detailed placement then cannot legalize them. In the floorplan
of deint as one unit, for example, the channel was 5.16 um wide, which left
1.16 um of row, and the rule removed 632 of its 2720 row segments. The
floorplans of presync and r2c have no row under 10 um and do not change.

The CIR block of chest holds one 2048-word RAM, 166.6 um tall, and a square
core at the 40 % utilization of every layout would be 126 um high. Its core
is therefore twice as tall as it is wide (``CORE_ASPECT_RATIO``), at the same
utilization.

Gate level
~~~~~~~~~~

``make gl`` synthesizes ``scv_regs``, ``scv_ctrl``, ``scv_front``,
``scv_demap`` and ``scv_deint`` flat (``make -C syn gl-netlist-<unit>``), runs
each unit testbench on its netlist in Verilator, and runs the netlist from
unknown flops through reset in Icarus.

``make gl-top`` is a mixed-level run of the top-level testbench. The flat
netlists of those five units replace their RTL, and every other unit (r2c,
resamp, presync, fft, postsync, chest, refill and eq) stays in RTL with the
behavioural RAM models. It runs ``awgn_2k_g32_64qam`` (2K, guard 1/32,
64-QAM, AWGN, both branches) with every check of the case. That case passes
through each netlist: front captures the ADC words and drives the tuner gain
word, ctrl acquires and tracks, regs takes the configuration and tables over
APB and reports the MER and TPS, demap produces the soft bits and the MER,
and deint reorders the bits onto the HP stream. ``GL_TOP_UNITS`` and
``GL_TOP_CASE`` select other units and another case.

The netlists simulate with the ASAP7 combinational cell models, the flop
models of ``dv/gl/scv_gl_cells.v`` and the macro models of
``dv/gl/scv_gl_macros.v``. The PDK's own flop with asynchronous set and reset
loses a pipeline stage in Verilator at zero delay, so it is not used there.
The top-level build skips the profile and link-time optimization of the RTL
build, because the netlists make the generated C++ several times larger.
