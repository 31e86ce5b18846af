Interface specification
=======================

``scv_demod`` takes two branches of 12-bit ADC samples, demodulates DVB-T-class
COFDM symbols (2K and 8K, every guard, QPSK to 64-QAM with hierarchy) and
delivers CSI-weighted soft bits on two AXI4-Stream ports, with a third port for
equalized cells. Firmware configures it over APB4 and loads the carrier maps and
interleaver permutations into table RAMs. This page defines everything seen at
the ports and registers. Widths and named constants are those of ``scv_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - port
     - dir
     - width
     - meaning
   * - ``clk_adc``
     - in
     - 1
     - ADC clock, 128/7 MHz (18.286 MHz)
   * - ``rst_adc_n``
     - in
     - 1
     - ADC-domain reset, active low, asynchronous
   * - ``adc_i``, ``adc_q``
     - in
     - 2 x 12
     - ADC words per branch, two's complement, sampled on ``clk_adc``. ``adc_q``
       is ignored for real low-IF input. At low IF the wanted spectrum lies
       above 32/7 MHz and is not inverted, so ``adc_i`` mixed by (-j)^n gives
       the baseband signal
   * - ``clk``
     - in
     - 1
     - processing clock, 46 x 64/7 MHz (420.571 MHz)
   * - ``rst_n``
     - in
     - 1
     - processing-domain reset, active low, asynchronous
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 completer, 18-bit byte address, 32-bit data, with ``pstrb`` and
       ``pprot``
   * - ``agc_word``
     - out
     - 2 x 12
     - tuner gain word per branch, unsigned, registered on ``clk``. A larger
       word asks for more gain. The testbench tuner applies
       (``agc_word`` - 2048)/32 dB
   * - ``afc_word``
     - out
     - 24
     - tuner frequency correction, signed, registered on ``clk``
   * - ``m_axis_hp_*``
     - out
     - 8 / 17
     - high-priority soft bits: ``tvalid``, ``tready``, ``tdata``, ``tuser``,
       ``tlast``
   * - ``m_axis_lp_*``
     - out
     - 8 / 17
     - low-priority soft bits, same format
   * - ``m_axis_mon_*``
     - out
     - 32 / 32
     - equalized cells and CSI
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

``afc_word`` is in units of the r2c NCO: one LSB is 128/7 MHz / 2\ :sup:`24`
(about 1.09 Hz). A positive value asks the tuner to move its local oscillator so
that the received spectrum moves down by that amount.

Clocks and resets
-----------------

``clk`` runs at 23 times ``clk_adc`` within +-200 ppm. Both resets are
asynchronous in assertion and released synchronously inside the block. The ADC
domain holds only the capture registers, clip detection and the write side of
the crossing FIFO.

A processing-domain reset returns every register to its reset value, disables
the receiver and clears every FIFO and statistic. While ``rst_n`` is low and for
three ``clk`` cycles after it rises, ``pready``, ``m_axis_*_tvalid`` and ``irq``
are low, and the tuner words hold their reset values: ``agc_word`` reads 2048
(0 dB at the tuner) on each branch and ``afc_word`` reads 0. An APB transfer
whose setup phase falls in that window is completed after it with the reset
values. Table RAMs keep their contents through any reset.

An ADC-domain reset alone stops capture. The crossing FIFO is reset as a whole
from either reset, and both pointers stay in reset until each side has seen the
other side enter reset, so neither side ever sees a pointer jump. When the FIFO
restarts after an ADC-domain reset, the processing side raises a gap event: the
symbol being collected is dropped whole, ``IRQ_STATUS.GAP`` is set, and an
enabled receiver returns to search. Whether the first start of the FIFO after a
reset of both domains raises a gap event is free. A reset that comes before the
FIFO has restarted from the previous one joins that restart, which raises one
gap event. While the ADC domain is in reset, ``STATUS.ADC_RESET`` reads 1.

Samples that enter the FIFO in the cycle a reset of either domain asserts may
be lost; the order between a reset and a sample in flight is free, and the gap
event covers both outcomes.

An enabled receiver also returns to search when no sample has arrived for
``CFG_TIMING.STARVE`` x 64 cycles. Starvation is not watched during AGC
settling, which ends on its own timeout.

Normal operation
----------------

Firmware loads the tables, writes the shadow configuration, sets
``CTRL.COMMIT`` and then ``CTRL.ENABLE``. The receiver settles the AGC, searches
for the guard correlation, places the FFT window, finds the integer frequency
offset and the scattered-pilot phase, fills the pilot store, declares lock and
then delivers every symbol it judges good on the soft-bit ports. With blind
acquisition the mode and guard are found by the receiver. Otherwise they come
from the configuration. Clearing ``CTRL.ENABLE`` ends the lock, so symbols
whose last cell has reached the deinterleaver leave whole, and a symbol still
entering it is refused whole.

Per symbol the chain delivers:

* on ``m_axis_hp`` (and ``m_axis_lp`` for hierarchical modulation) the soft
  bits of every data cell, deinterleaved, as one packet ending with ``tlast``;
* on ``m_axis_mon`` every active cell after equalization with its CSI;
* one TPS raw bit into the TPS FIFO;
* an MER figure and statistics.

Acquisition timeline
~~~~~~~~~~~~~~~~~~~~

Symbols are counted in periods of the received mode and guard, from the first
sample after ``CTRL.ENABLE`` is set. The table gives each step of a 2K blind
acquisition, the period by whose end the plan has it done, and the period at
which the block first entered the state named in the step in three named
tests: 2K with known mode and guard (``top-sync_int_m128_2k``, guard 1/8, -128
carriers, -20 ppm), 2K blind (``top-sync_blind_2k``, the median over its
trials) and 8K with known mode and guard (``top-sync_8k_200ppm``, guard 1/32,
+200 ppm, which finds the guard on its second search). The measured figures
come from the state trace of each run and the first beat of its first valid
symbol. A step the plan does not list has no plan figure.

.. list-table::
   :header-rows: 1

   * - step
     - plan
     - 2K known
     - 2K blind
     - 8K known
   * - AGC settle and correlator line fill (search state)
     - 1
     - 0.4
     - 0.5
     - 0.1
   * - guard, coarse timing and fractional frequency found (FFT start state)
     - 3
     - 3.0
     - 3.2
     - 7.6 (second search)
   * - second FFT symbol, integer offset and pilot phase (integer-offset
       state)
     - 5
     - 5.8
     - 6.2
     - 10.6
   * - integer offset and first preload applied (fill state)
     -
     - 6.8
     - 7.1
     - 10.6 (offset only)
   * - first window of the fill framed (track state)
     - 5
     - 7.5
     - 7.8
     - 11.1
   * - lock declared
     -
     - 9.6
     - 9.9
     - 16.3
   * - first valid soft bits
     - 10 (blind), at most 10 (known)
     - 12.7
     - 13.0
     - 19.4

The plan stores the second integer-search symbol as the first symbol of the
fill. The block cannot, because the scattered-pilot phase of that window is
known only from its own result, after the framer has tagged it. In 2K with a
non-zero integer offset the window after it is searched once more at the same
NCO (the sequencer stays in the integer-offset state 5 for it). This
confirming window, read at the found offset like the one before it, gives the
first valid symbol pair and so the first rate and frequency preload. The
integer offset and the preloads then go into the r2c NCO and the resampler
together, and their steps land in the window being collected, which is held
out. The fill starts with the window after that one, with the rate already
loaded, and its second symbol is the first that can be delivered. The
confirming window must find the same offset with a valid slope. Otherwise, or
when its result has not come within two symbol periods, the offset of the
first search is applied and the first preload comes from the fill.

For example, the first window framed after a reset has symbol count 0. In 2K
with a non-zero integer offset, counts 0 and 1 are the integer-search windows,
2 is the confirming window and 3 is the window that holds the steps. The fill
starts at count 4, which is not delivered, so count 5 is the first symbol that
can leave. Every window enters chest, which holds three symbols. Window 0
leaves chest as window 3 enters it, and because no window before the fill
stores its pilots, it reaches the equalizer with a channel estimate of zero
and shows on the monitor stream with every cell and CSI at 0. The restart at
count 4 discards windows 1 to 3 in chest, so the monitor stream reads counts 0,
4, 5, 6 and so on.

In 8K the confirming window would take the acquisition past the bound of four
8K symbols at guard 1/4 (see "Sequencer bound"), so the integer offset goes
into the NCO as soon as it is found and the fill starts with the window after
the one that holds its step. The first preload then comes from the first two
symbols of the fill, and the third symbol, whose pair straddles that preload,
fails the entry test. The first delivered symbol is then at the earliest the
fourth of the fill. A preload from a steep slope restarts the fill (see
below), and the count starts again with the new fill.

The first symbol of a fill is never delivered, because it leaves the data
delay before an impulse response from a complete pilot grid exists. A symbol
reaches the deinterleaver during the drain of the third symbol after it, about
four periods after its window started.

Every acquisition estimate is measured over the symbols at hand and applied
at once as a preload, and the loops then only remove what is left:

.. list-table::
   :header-rows: 1

   * - estimate
     - measured on
     - applied to
     - applied when
   * - fractional frequency
     - presync's guard correlation at the peak
     - r2c NCO
     - as the guard is found
   * - integer offset and pilot phase
     - continual-pilot correlation of the two integer-search symbols
     - r2c NCO, framer pilot phase (with ``AFC_TUNER`` the whole NCO word
       moves into ``afc_word``)
     - as the search finds it
   * - sampling rate, first preload
     - pilot phase slope of the first valid symbol pair (see below)
     - resampler rate
     - magnitude at least 512
   * - residual frequency, first preload
     - combined CPE of the same pair
     - r2c NCO
     - magnitude at least 256
   * - sampling rate, second preload
     - slope of the first pair framed after the first preload had landed
     - resampler rate
     - magnitude at least 512
   * - residual frequency, second preload
     - combined CPE of that pair
     - r2c NCO
     - magnitude at least 256
   * - sampling rate and residual frequency, last preload
     - slope and combined CPE of the first pair framed after a steep second
       preload had landed
     - resampler rate, r2c NCO
     - as for the second preload

The first valid pair is the pair of integer-search symbols when both were read
at one offset (an integer offset of 0 without ``AFC_TUNER``), in 2K otherwise
the last search window and the confirming one, and in 8K or without a
confirmation the first two symbols of the fill. The two windows of a pair are
always consecutive windows of one acquisition (see "Frequency and timing
loops"), so no preload or integer offset comes from a window framed before a
return to search. The same holds for the fractional frequency. A return to
search from any state other than search zeroes the NCO word, but presync
averages the correlation of its first two windows after the restart, and the
first of them still holds samples taken with the old word. The sequencer
therefore skips the first guard peak that presync confirms after such a return
and takes the next one, about one period later. A fraction taken from the first
peak can leave a residual of a quarter carrier, which biases the slope of the
confirming pair (at 2K, 45 ppm at no clock offset). The second preload comes
from the result two symbols after the one the first came from, and a last
preload from the result two symbols after a steep second one. Slope and CPE are in
units of 2\ :sup:`-16` turn per symbol. A rate preload takes the timing drift
that postsync forms from the quarter-band span and converts it to the rate
word exactly (see "Frequency and timing loops"). The second and last preloads
take half the drift unless their own pair or the pair of the preload before
was steep. The CPE converts to carriers by a factor of 1 - 2\ :sup:`g-5`,
where g is the guard code (0 for 1/32 to 3 for 1/4), which approximates
1/(1 + guard). The confirming pair is
read at a carrier shift that the NCO does not hold yet, and a shift of k
carriers turns every pilot by k Ng / N turns per symbol, so that part (k
shifted left by 11 + g) is taken off the combined CPE modulo one turn. For example, -10 carriers at guard 1/4 turn the pilots by
half a turn per symbol, which is no frequency error. Presync's acquisition
frequency loop stops as the third window after the guard was found starts
(count 2 in the example above). Presync reports a guard peak about half a
period after it, so a later update would step the NCO inside or after the
pair that gives the first preload and stay behind as a residual. The timing
loop and the CPE tracking loop take their first result two symbols after the
one the final preload came from, so no loop sees a slope or a CPE whose pair
straddles a preload.

A pair whose slope is 8192 or more in magnitude (about 0.6 samples of timing
drift per symbol, in 8K beyond about 55 ppm) is steep. The CPE of a steep pair
is off by thousands of LSB, and so is presync's fraction. A steep pair
therefore takes a frequency preload only when its CPE is a quarter turn
(16384) or more, presync's latest fraction has the same sign and is 256 or
more in magnitude, and the slope is below 24576. The preload is then that
fraction. A smaller or disputed error waits for the last pair. The first
presync result after each preload or frequency step is skipped, because it may
come from a window before the step. Beyond about N/K samples of drift per
symbol (K active carriers, in 8K guard 1/16 about 140 ppm) the guard
correlation changes sign, and presync's fraction is then half a carrier out. A
slope of 24576 (three eighths of a turn) keeps a margin below that drift, and
a steeper pair preloads the rate alone. The fraction taken at the guard search
can be out in the same way, and the CPE of the first pair that is not steep
then lands near half a turn, where its sign is noise. When a CPE of a quarter
turn (16384) or more disagrees in sign with presync's latest fraction, and
that fraction is at least 1/8 carrier (8192) in magnitude, the CPE is taken
one turn the other way before it is converted.

A preload taken inside the fill restarts the pilot store with the first window
framed after it when its pair is steep or its CPE is a quarter turn or more.
The pilots stored before such a step sit out of step with the later ones, and
chest's delay profile would average their aliases for several symbols. No lock
is declared on a result that is steep or carries a CPE of a quarter turn or
more while a preload is still due, nor while the last preload is due, so the
lock is judged on the fill that follows. For example, in
``top-sync_8k_pre300_m200ppm`` (8K, guard 1/16, -200 ppm, -2.6 carriers) the
guard search leaves about half a carrier of frequency error. The first slope
of the fill saturates at 32319 and gives a rate preload alone, which removes
about 0.92 of the 1.74 samples of drift per symbol. The second pair is then
still steep, so its preload (which overshoots to about -227 ppm) restarts the
fill once more. The last preload takes the whole drift of its pair, because
that second pair was steep, and brings the rate to within 0.3 ppm of where the
timing loop settles. The lock is judged on the fill after the last preload.

``ACQ[7:0]`` measures each acquisition. Ctrl counts processing cycles from its
start (the enable, or the loss of lock, starvation, gap or re-synchronization
that sent the sequencer back to search) to the cycle in which the last cell of
the first symbol it delivers reaches the deinterleaver. A commit that lands
while the sequencer is in AGC settling or search does not restart the count.
Ctrl divides the count by the symbol period of the mode and guard found,
rounding to the nearest period, and holds the result until the next
acquisition delivers. It reads 0 until the first one has. The first beat of
that symbol leaves soon after its last cell is written, so ``ACQ[7:0]`` lies
within one period of the time from the start to that beat.

Lock is judged on the symbols of the pilot-store fill, from its first window
on. Results of windows framed before the fill are not judged. Lock is declared
on the result of the ``CFG_LOCK.LOCK``-th good symbol in a row, which with the
default of two comes about two periods before the first of them reaches the
deinterleaver. A symbol is good when its continual-pilot correlation reaches a
quarter of the running mean of the good symbols before it (the first symbol of
a fill sets that mean). Once locked, a symbol is also bad when presync has
missed the guard peak twice in a row. The misses are counted at the postsync
results. A result counts a miss when no presync result of the current mode
and guard with ``found`` set has come since the previous postsync result, and
every such presync result clears the count. Only results while
``STATUS.LOCKED`` is 1 count misses, so every lock starts with none. A result
counts no miss either when the sequencer stepped the r2c NCO, the tuner word
or the resampler rate within three symbol periods before the previous result
or after it, because such a step spoils the guard correlation of the window
that holds it and the confirmation of the next window. These steps are the
coarse frequency, the acquisition frequency loop, the integer offset, the rate
and frequency preloads, and a tuner handover with its settling time. For
example, with ``CFG_LOCK`` = 0x11 in 2K the lock comes on the first result of
the fill, and the two windows spoiled by the integer-offset and first-preload
steps do not count against it. A good symbol whose CPE jumped
against the previous ones (``jumped`` in the postsync result, a frequency step
inside its window) counts for neither lock nor loss, while a bad one counts
towards loss whether it jumped or not.

The first result of a fill compares its window with the window framed before
the fill, and the second result compares the first window of the fill. Either
can therefore pair with a window that holds no signal, and its noise would then
set a mean that every later noise window passes. So the first two symbols of a
fill are judged once more when the result of the next symbol arrives. A symbol
whose correlation is below a quarter of the next symbol's fails the pilot test
after the fact, and the mean starts again from the next symbol. Such a failure
ends the run of good symbols for lock, but it does not count towards loss, so
a lock already declared on that symbol stays.

The specification limit is valid soft bits within 14 symbols for 2K blind
acquisition at 15 dB SNR, with up to +-64 carrier spacings and +-100 ppm of
offset. A failed attempt retries with the integer search widened to +-129
carriers and a wider timing window. In the wider window the guard correlator
confirms a peak whose position repeats one symbol period later within guard/4 +
4 samples, where a first attempt needs guard/8 + 2 (for example 20 instead of
10 samples at 2K, guard 1/32). The retry window stays on until the receiver is
locked.

The guard correlator adds the two branches' correlations with weights that it
measures at each lag, so a dead or faded antenna adds little of its noise. It
keeps a running sum per branch, and the peak trackers, the plateau edges and
the fractional frequency all work on the weighted sum. The weights come from
blocks of 2560 samples at the 2K lag and 10240 at the 8K lag, the first of
which starts with the first complete sum over the 1/32 guard (64 samples at
2K, 256 at 8K). In each block the correlator takes the sample where the two
branches' magnitudes over the 1/32 guard add up highest (a magnitude is the
larger component plus half the smaller). There it reads each branch less a
floor of sqrt(3.375 W) for a window of W samples, which is 14 at 2K and 29 at
8K and lies near twice the mean magnitude of noise alone. The weights then
follow from the weaker reading's share r of the stronger one:

.. list-table::
   :header-rows: 1

   * - condition
     - stronger branch
     - weaker branch
   * - stronger branch's magnitude below twice the floor
     - 1
     - 1
   * - r of 3/4 or more
     - 1
     - 1
   * - r below 3/4, rounded down to eighths
     - sqrt(2 / (1 + r\ :sup:`2`))
     - r sqrt(2 / (1 + r\ :sup:`2`))

Weights are held in sixteenths. For r of 0 to 5 eighths they are 23 and 0, 22
and 3, 22 and 5, 21 and 8, 20 and 10, and 19 and 12 sixteenths. A weighted sum
is rounded to the nearest integer, halves upward. The squares of the weights
add up to two, so the noise of the weighted sum stays that of two equal
branches, against which the trackers' thresholds are set. Equal weights give
the plain sum. A weight above one rises by at most 2/16 per block, because each
tracker sets its thresholds from the previous window's peak. For example, when
a branch's share falls from 3/4 or more to 0 between two blocks, that branch
goes to weight 0 at once and the other goes from 18/16 to 23/16 over four
blocks. The weights start at one after a reset and are kept when a search
starts again.

Until the first block after a reset has closed, the correlator also reads the
two branches at every sample. At the first sample where one branch reads 2.5
floors or more (35 at 2K, 72 at 8K) while the other reads below the floor, the
weights from that sample are taken at once, without the limit on the rise.
With one antenna dead, the live branch therefore goes straight to 23/16 and
the dead one to 0 on the rising edge of the first live peak. Because the
squares still add up to two, the tracker window that holds this peak sees the
same noise level before and after the change, and the peak is judged at its
full weight.

The block goes on to its normal close, and its weights are then set from its
highest sample by the table as usual, with the limit on the rise. A dead
antenna keeps its weight of 0. A live branch that read below the floor only
for a moment (under Doppler, one path of it may have faded at the rising edge
of the peak) is read at the highest sample of the whole block and gets its
weight back at that close. Later blocks have no early decision.

The guard correlator looks for the peak in windows of one symbol period. After
a significant peak the next window is placed with the expected peak in its
middle. When that window would have to start before the present one ends, it
starts at once and is shorter. When it would start later, the samples in
between are skipped, so a peak that straddles the end of a window is never
taken twice. When such a peak lies less than two guards or a quarter period
(whichever is smaller) into its window, the next window starts that close to
its expected peak, and its run above half the peak may be cut. That window is
neither used to confirm nor kept as the reference, and the window after it is
compared with the earlier one. During tracking it is reported without
``found``. For example at 2K, guard 1/32, a first peak 100 samples into its
window costs one period, and one 200 samples in does not.

With the mode and guard known, two strong paths far apart give the
correlation a flat top, on which the peak wanders by up to their distance from
one period to the next. The first significant window of a search has no
half-level run of its own yet, so its peak counts as repeated when it lies
inside the next window's run above half the first peak, provided that run is
wider than a single path could make it and the two peaks are similar. With T
half the first peak and M the next window's peak, a single path's triangle
stays above T for at most G (1 - T/M) samples on each side of its top, where G
is the guard length. The half-width of the run must therefore exceed
G (1 - T/M) + G/16 + 2 samples, and also G/4. The margin of G/16 covers the
noise on the flanks of a single path. T/M is rounded down to a multiple of
1/32 for this test, and the test is made only for 15/32 to 19/32, that is for
a first peak from 15/16 to just under 1.25 times the next one. A lower first
peak (one cut by the gap of an ADC reset, for example) would widen the next
run by its low threshold and put the reported edge early on the flank.

For example, two equal paths 80 % of a guard apart measure a half-width of
about 0.8 G against a bound of 0.56 G when both peaks are equal, and the
tilted plateau of a -3 dB path 1500 samples after the first at 8K guard 1/4
measures about 0.6 G. Use case 1's paths, 1638 samples apart at 8K guard 1/4,
are then confirmed within four periods like a single path. A blind search
keeps the tighter rule, because a wrong guard length also gives a flat top.

The edges of a window confirmed by its width are measured against the first
window's peak, which often sits high on the noisy flat top. When that peak is
at least 17/16 of the window's own (T/M of 17/32 or more), the window reports
the edges of its run above 11/16 of the first peak instead of 3/4. The edges
then lie between 0.73 and 0.86 of the window's own peak, close to the 3/4 of
other confirmations, and the run above 3/4 of the first peak, which such a top
breaks up, cannot start the first FFT window late.

``ACQ[15:8]`` reads the failed attempts before the last lock, from 0
(locked on the first attempt) to 3 (three or more). A search timeout, an
integer search without result, a fill timeout and bad symbols before lock
count as failed attempts, except the timeout of the first search after a loss
of lock, which mostly watches the gap.

An integer offset is taken only when its correlation peak reaches three times
the mean over all shifts of the search window. An offset just outside the
window therefore yields no result rather than a neighbouring integer, the
``FFT_START`` state times out after three symbol periods, and the retry searches
+-129 carriers. The retry keeps the framer running and does not search the
guard again, so the widened search works on the next result pair. For example
at +129.3 carriers the fraction is taken at +0.3, the first search finds
nothing, and the state trace reads search, FFT start, retry (9, 16 cycles
long), FFT start, integer offset taken, fill, tracking, with ``ACQ[15:8]`` = 1.
Presync searches with the wide tolerance only after an attempt has returned to
``SEARCH``. At the edge of the window plus half a carrier (128.5 carriers), the
fractional estimate takes the half carrier to either side. The residual is then
128, found on the first attempt, or 129, found on the retry. With integer
offsets beyond +-128 the block must deliver valid soft bits within 2 x 14
symbol periods of the enable.

Loss is detected from the same per-symbol judgement as lock. ``CFG_LOCK.LOSS``
bad symbols in a row, or no postsync result for two symbol periods, end the
lock, set ``IRQ_STATUS.LOSS`` and restart the search. ``IRQ_STATUS.LOSS`` must
be set within ``CFG_LOCK.LOSS`` + 2 symbol periods of the lost mode after the
last sample of the signal (one period for the window that straddles the end
and one for the processing of the last window), and never while the signal is
present, except by the delivery rule below.

A lock under which no symbol is delivered ends in the same way. Symbols that
pass the pilot test but are refused by their verdict (a jumped CPE, the entry
test, a window veto, see "Delivery") count towards neither rule above, and
without a further rule such a lock would never end. So once ``STATUS.LOCKED``
has been 1 in tracking for 16 symbol periods since the lock or since the last
delivered symbol, the lock ends, ``IRQ_STATUS.LOSS`` is set and the search
starts again. A symbol counts as delivered when its verdict passes the last
read at the deinterleaver. A symbol that the output buffer drops under FEC
backpressure has passed that read, so backpressure alone never ends a lock.
The bound leaves room for normal operation. The first delivery comes about
three periods after the lock, a window move vetoes a few symbols, and a
single symbol that fails the pilot test refuses seven verdicts, which leaves
eight periods between two delivered symbols. For example, in 2K guard 1/4 a
lock ends 1,884,160 cycles (16 x 2,560 x 46) after its last delivered symbol
when every later symbol has a jumped CPE.

The relock bound is the bound within which an enabled receiver, after the
signal returns in either mode, delivers valid soft bits again: 2 x 14 symbols
of the returning mode after the first sample of the returning signal, plus the
loss detection window of ``CFG_LOCK.LOSS`` symbols. It assumes that the lock
on the returning signal delivers. A lock that delivers nothing ends 16
periods after it was declared, and the bound then starts again with the new
search.

With ``AFC_TUNER`` set, the integer offset and the acquisition integrator move
into ``afc_word`` as soon as the integer offset is taken (in 2K after the
confirming window), and the sequencer
waits in tuner settling (state 8) for ``TUNER_SETTLE`` x 1024 cycles. The
tuner law is exact, so no second integer search is needed, and the pilot-store
fill starts with the first window framed after the settling time. No window
framed before that is delivered, and lock, the preloads of the residual rate
and frequency (into the resampler and the r2c NCO) and delivery then follow as
without ``AFC_TUNER``, with the entry test for the first delivery. After lock the digital handover moves only the loop
integrators, so ``afc_word`` steps once per acquisition. Valid soft bits must
arrive within 14 symbol periods plus ``TUNER_SETTLE`` x 1024 cycles of the
enable.

Delivery
~~~~~~~~

Every symbol from the first pilot-store window on carries the deliver flag in
its tag. Ctrl judges each of them from its postsync result and keeps one
verdict per symbol count modulo 16. A symbol leaves on the soft-bit ports only
if its verdict is set and ``STATUS.LOCKED`` is 1 when its first and its last
cell reach the deinterleaver. A refused symbol is dropped whole and shows only
as a gap in the symbol counts of ``tuser``, without the drop flag. Every
delivered symbol is whole.

In tracking a symbol is refused only on its own evidence, which is one of:

* its continual-pilot correlation is below a quarter of the running mean of
  the good symbols before it (the pilot test of "Acquisition timeline");
* its CPE jumped (``jumped`` in the postsync result, see "Frequency and
  timing loops");
* the window placement found its window outside the span free of intersymbol
  interference (see "Window placement");
* one of the three symbols before it or one of the three after it failed the
  pilot test, because chest interpolates its pilots from those symbols.

A symbol that fails the pilot test after the fact (see "Acquisition
timeline") refuses the same span, from the three symbols before it to the
three after it. For example, when the window before the first window F of a
fill holds no signal, F fails with the result of F + 1, the verdicts of F + 1
to F + 3 are refused, and F + 4 is the first symbol that can leave. When F
itself holds no signal, F + 1 fails with the result of F + 2, and F + 2 to
F + 4 are refused (``unit-ctrl``, scenario ``fill_after_quiet``).

The state of the frequency and timing loops plays no part, because chest
absorbs what the loops leave. Under the fading of use case 1 at least 95 % of
the symbols after the first delivered one must leave.

The first delivery of a fill has two further rules. A fill starts with every
acquisition, re-synchronization, retry and tuner handover, and again when a
preload restarts the pilot store (see "Acquisition timeline"). The first
window of a fill is never delivered. Until a symbol has passed the entry test
below while ``STATUS.LOCKED`` is set, every symbol must also pass that test,
and from then on only the evidence above counts. The entry test takes the
symbol's own residuals from the pilot pass:

.. list-table::
   :header-rows: 1

   * - residual
     - entry bound
     - about
   * - pilot phase slope (postsync ``slope``, which must be valid)
     - magnitude below 1024
     - 15 ppm in 2K, 4 ppm in 8K
   * - combined CPE (postsync ``cpe_combined``, see "Frequency and timing
       loops")
     - magnitude below 1024
     - 0.1 rad per symbol, 0.016 carrier

Both are in units of 2\ :sup:`-16` turn per symbol. A symbol whose pair
straddles a preload (the first result after a preload of "Acquisition
timeline") holds part of the correction in its own slope and CPE. After the
first preload it fails the entry test, because the pilots stored before that
preload sit out of step with its own. After a later preload from a pair that
is not steep, which only finishes the earlier ones, it is judged with the
slope and CPE of the next symbol instead, one result later. For example, in 2K
the second symbol of the fill passes when its own slope and CPE are within the
bounds. If it misses them, its pair gives the second preload, and the third
symbol passes when the fourth symbol's slope and CPE are within the bounds.

The verdict of a symbol is written one cycle after its postsync result. The
deinterleaver reads it with the first cell of the symbol, to admit it to the
output buffer, and again with its last cell, and only the second read is
final. A symbol leaves chest during the drain of the third symbol after it,
and postsync reports that symbol's result once its drain has ended. The first
read therefore leads the judgement of the third symbol after it (by about 0.1
period in 2K), and the last read follows it. The assertion
``a_read_after_judgement`` in ``scv_ctrl_deliver`` checks, for every symbol
that passes its last read, that the judgement of the third symbol after it has
been written.

At the ports this means that no soft bit leaves while ``STATUS.LOCKED`` is 0,
that the first symbol count of each fill never appears in ``tuser``, and that
a symbol whose window, or the window of one of the three symbols on either
side of it, holds no signal is never delivered. Only windows from the one
before the first window of the fill on count here, because no result of the
fill pairs with an earlier window and the pilot store holds none of its
pilots. For example, when a fill starts two windows after a window without
signal, the second symbol of the fill can leave although it lies three
windows after the empty one.

Sequencer bound
~~~~~~~~~~~~~~~

Every waiting state of the sequencer has a timeout. From any state the
sequencer reaches ``SEARCH`` or ``TRACK`` within 4 x 10240 resampled samples
(four 8K symbols at guard 1/4), or within the starvation timeout when no
sample arrives, whichever is larger. After a step of ``afc_word`` the bound
grows by ``TUNER_SETTLE`` x 1024 cycles.

Window placement
~~~~~~~~~~~~~~~~

After each symbol chest transforms the temporally interpolated pilot grid of
one branch (branches alternate) into an impulse response and averages its
power into a profile of N/3 samples in bins of 2/3 sample. Bin b holds the
delay 2b/3 samples in the frame set at acquisition, modulo N/3, because
postsync's ramp has already taken every committed window move out of the
pilots, so a window move needs no restart of the average. Each new response
enters with weight 1/2, so a path that fades out falls under 1/32 of the
strongest within five symbols (the echo of ``top-echo_fade_2k_g4``). The average
starts again with the first response of every pilot-store fill (tag flag
``restart``), after a flush and on a change of mode, and a symbol flagged
``transient`` is left out of it. A response whose grid has a held estimate
(see "Temporal interpolation") shows images of every path N/12 samples to
either side, so once the average holds one response without held estimates,
such responses are left out and give no window result. Until then, at the
start of a fill, they enter as any other response. Every return to search
flushes chest. A bin
counts as a path when its averaged power is at least 1/32 of the strongest
bin (-15 dB). For the first and last
path of the chosen interval, which give the spread and so the interpolator
set, a path must also reach 16 times the mean of the bins under that level
(the mean is divided by the power of two at or below their count, so it can
read up to 3 dB high). This reads the profile against its own noise floor, so
noise that blanked instants leave on every pilot raises the floor without
counting as paths and widening the interpolator.

A response enters the profile only when its strongest sample reaches 32 times
(15 dB) the mean power of all its samples. Each branch has its own AGC, so a
dead branch gives noise at the same level as a live branch, and its strongest
sample stays well under that bound. Its responses are therefore left out, and
the profile then follows the live branch alone, from every other symbol. A
faded branch still enters, because the transform of its pilots gathers its
paths far above its own noise (a single path at 0 dB SNR per carrier stands
about 24 dB over the mean in 2K). Two live branches both enter. A response
that is left out gives no window result, and a restart of the average waits
for the first response that enters.

Because the grid repeats the response every N/3 samples, two paths d apart
read the same as two paths N/3 - d apart. Chest therefore forms two placements
of the N/3 interval, each starting at the path that follows one of the two
largest gaps between counted paths. For each placement it takes the centre of
the counted bins weighted by their averaged power, with the bins before the
placement's start read one interval later, and it keeps the placement whose
centre lies nearer the middle of presync's plateau (halfway between its
leading and trailing edges), compared modulo N/3 in the acquisition frame.
The plateau middle is used because the noise moves both edges outward by
similar amounts, whereas the leading edge alone lies 130 to 300 samples ahead
of the first path at 2K guard 1/4 and 20 dB.

For example, two equal paths at 0 and 409.6 samples in 2K leave gaps of 409.6
and 273 samples, and the two placements put the centre at 204.8 and at 546
samples. A plateau middle near 205 picks the first, which reads the paths
409.6 samples apart. In use case 1 (8K, paths 1638 samples apart on a circle
of 2731) the centres of two equal paths differ by N/6 = 1365 samples.

The weighting matters when one path has faded. The plateau middle then moves
towards the strong path and stops a little short of it, on the side of the
weak one. In ``top-mobile_8k_g4_seed2`` the fill starts with the first path
8 dB below the second, and the plateau middle lies 89 samples before the
second path. That is 730 samples from the span centre of the right placement
and 635 from the span centre of the wrong one, but 130 and 235 samples from
their weighted centres, so the right placement is taken. As the weak path
fades further both weighted centres approach the strong path, and the choice
matters less for the window.

The largest gap alone reads every span up to N/6 right, so a second gap
shorter than a quarter of the largest gives no placement, and neither does a
gap of zero bins, which lies inside one path.

Chest relates the plateau middle to the captured symbol by its window-start
index, brings the difference into one symbol period by whole periods and adds
the window offset. When this fails (no confirmed presync result yet, a plateau
wider than half a symbol period, or one too many periods away) the interval
follows the largest gap and is unwrapped around the middle of the current
guard. The spread is the distance from the first to the last path of the
chosen interval.

Once the average holds a placement, a later result keeps the placement that
starts at the same path (within N/192 samples, 11 in 2K) unless the other
one's weighted centre lies nearer the plateau middle by more than N/12
samples, half the distance between the two centres of two equal paths. A path that has faded from
presync's plateau but not yet from the average (the echo of
``top-echo_fade_2k_g4`` during its fade) therefore does not flip the interval.

Before frequency interpolation chest turns the grid so that the middle of the
counted paths sits at delay zero, and turns the estimates back afterwards.
Until the first impulse response after a reset or a flush it does not turn the
grid, so the first symbol out of a fill is interpolated around the window
start.

When the counted paths span at most one guard length, the window target puts
them in the middle of the guard, so the window starts (guard - spread)/2
samples before the first path. When they span more than the guard (an echo
longer than the guard, for example 96 samples at 2K guard 1/32), no position
is free of intersymbol interference. The target then considers only the
guard-length spans that begin at a counted path, takes the one that holds the
most profile energy, and starts the window on the first useful sample of that
path. Paths outside that span act as interference, and starting at a path
rather than anywhere in an equally strong span keeps the later paths as close
to the guard as possible. With paths at 0 (0 dB) and 96 samples (-6 dB) and a
64-sample guard, the window starts on the first path, so the echo reaches 32
samples past the guard. For such a channel the equalized-cell MER must come
within 0.3 dB of the model's MER computed for the
block's own window positions, the same rule as for every other channel.

The first window after acquisition starts on the leading edge of presync's
plateau, where the correlation first reaches 3/4 of its peak. The trailing
edge is where it last stays above 3/4 after the peak, and presync reports both
edges (``plateau_edge`` and ``plateau_trail`` of its result) from every
confirmed window, during acquisition and tracking alike. The edge lies
about G/4 before a single path and (2G - D)/8 before the first of two equal
paths D apart. The edge scatters around these positions by up to about G/4,
more at low SNR, so the first window can take intersymbol interference from a
post-echo beyond about half the guard. Its symbols are then vetoed until the
window has moved. A first path that is
much weaker than a later one (a faded path) can leave the edge late.

Chest reports a new target only when it differs from the one reported last
by more than N/512 samples (4 in 2K, 16 in 8K), so a target that the averaged
profile moves by less stays where it was. The first result after the average
starts again is reported as it is. A profile without any counted path gives
no result.

The target is given in the frame set at acquisition. Postsync's ramp cancels
every window move that ctrl has committed, so the target does not move with
the window. Ctrl acts on every chest result from the pilot-store fill on. It
keeps the sum of the moves it has committed and steps the window by the whole
difference between the target and that sum, bounded to one guard length less
one sample. A result from a symbol framed before a move therefore gives the
same target and causes no second step, and no move is ever counted twice. A
difference of two samples or less causes no move. The step is handed to the
framer in the cycle after a boundary strobe and applies to the next window
start. The first chest result comes when the first symbol of the fill leaves
chest, that is after four symbols of the fill have entered it, about 4.5
symbol periods after the first fill window starts.

A window up to one guard length less one sample from the target therefore
reaches it at the second window start after the result, at most two symbol
periods after the result, and stays within two samples of it while the
target holds. A window further off needs one more result per guard length.
For example, in 2K guard 1/4 with one path at 20 dB SNR
(``top-awgn_2k_g4_16qam``), acquisition starts the window about 160 samples
before the path and one step of about -100 samples puts the path in the
middle of the guard. In 2K guard 1/32, a window 300 samples after the first
path (target -332) takes six steps, five of 63 samples and one of 17, on six
consecutive results.

Each result with a spread of at most one guard also judges the last eight
framed windows by the window offset in their tags. A window more than
(guard - spread)/2 + 4 samples from the target has intersymbol interference,
and ctrl vetoes its symbol in the delivery verdicts. With a wider spread no
window is free of interference and none is vetoed. A veto that arrives after
the deinterleaver has read the symbol's verdict has no effect. The first
result comes shortly after the last cell of the first fill symbol has left
chest (about 0.1 ms in 8K), so that symbol is delivered on its postsync
judgement alone.

Temporal interpolation
~~~~~~~~~~~~~~~~~~~~~~

Each grid carrier carries a scattered pilot every fourth symbol. The pilot
store keeps the last two of them per branch with their symbol counts. The
estimate of symbol m on a grid carrier is its own pilot when it has one, and
otherwise the linear interpolation between the pilots at counts p and p + 4
around m, weighted (p + 4 - m)/4 and (m - p)/4. A symbol flagged
``transient`` (which includes a ``jumped`` CPE) puts none of its pilots into
the store, and the first symbols of a fill have only one pilot on some
carriers. Where the pair is not complete the newest stored pilot is held,
as long as it lies at most seven counts before or after m, and beyond that
the estimate is 0. We call such an estimate held. For example, when symbol 12
of a fill is jumped, symbols 9 to 15 hold a pilot from another symbol on a
quarter of the grid carriers. When symbols 12 and 16 are both jumped, symbol
16 finds only the pilot of symbol 8 on those carriers, and its estimate there
is 0.

A stored symbol whose count lies more than eight counts after that of the
symbol stored before it starts a new fill, as the tag flag ``restart`` does,
because every pilot in the store is then past the hold limit.

Frequency interpolation
~~~~~~~~~~~~~~~~~~~~~~~

After temporal interpolation chest holds one estimate P\ :sub:`g` per branch
on each grid carrier k = 3g, g = 0 to G - 1, where G = (K + 2)/3 (569 in 2K,
2273 in 8K). Carriers 0 and K - 1 are grid carriers. Every carrier of the
symbol, grid carriers included, gets its estimate from a 16-tap FIR across that
grid. We centre the filter on the middle of the counted paths of the window
placement: with c the centre in samples of the symbol's own mode, counted from
the window start, the grid is turned to

    Q\ :sub:`g` = P\ :sub:`g` exp(+j 2 pi 3g c / N),

which moves the middle of the paths to delay zero. The estimate of carrier k is

    H\ :sub:`k` = exp(-j 2 pi k c / N) x sum over i = 0 to 15 of
    C[s][r][i] Q\ :sub:`w + i`

with the window start w = min(max(floor(k/3) - 7, 0), G - 16) and the row
r = k - 3w. Inside the grid r is 21, 22 or 23 (the target sits 7, 7 1/3 or
7 2/3 grid steps into the window). Near the two ends the window stops at the
grid edge and the target moves inside it, so the first carriers use rows 0 to
20 and the last ones rows 24 to 45, each designed for its own target
position. No pilot is mirrored or repeated. For example in 2K, carrier 10
uses w = 0 and r = 10, carrier 100 uses w = 26 and r = 22, and carrier 1704
uses w = 553 and r = 45 (the last tap itself). C is
the table of set s. A grid shorter than 16 carriers exists only in the
reduced build of the proofs. There w = 0 and the missing taps read zero.

c is the centre of the last impulse response that chest measured when the
symbol starts to leave the delay. Until the first impulse response after a
reset or a flush c is 0, and the set that ``FI_AUTO`` selects is set 3. The set s is ``CFG_CHEST.FI_SET`` of the symbol, or
with ``FI_AUTO`` the set that the measured spread selects against
``CFG_SPREAD01`` and ``CFG_SPREAD2``. Those registers reset to 0, which
selects set 3 for every spread, so firmware that sets ``FI_AUTO`` writes the
default thresholds of the table below.

Each set is a low-pass over the grid whose passband covers a total delay
span around the centre. Its bias is the largest error abs(H\ :sub:`k` -
exp(-j 2 pi k d / N)) for one path of unit gain at a delay d from the centre,
over every d inside the span and every carrier. The sets are designed for a
bias of -56 dB and, under that bound, for the least noise gain (the sum of the
squared taps). The margin to the limit of -45 dB covers two paths at once
(3 dB) and the rounding of the 12-bit datapath. Thresholds leave one eighth of
each span for the error of the measured centre. The figures below are those
of the quantized tables.

.. list-table::
   :header-rows: 1

   * - set
     - span
     - 2K samples
     - 8K samples
     - default threshold to the next set (8K samples)
     - worst bias, rows 21 to 23
     - worst bias, every row
   * - 0
     - N/32
     - 64
     - 256
     - 224
     - -55.7 dB
     - -55.2 dB
   * - 1
     - N/16
     - 128
     - 512
     - 448
     - -55.5 dB
     - -55.4 dB
   * - 2
     - N/8
     - 256
     - 1024
     - 896
     - -55.6 dB
     - -55.3 dB
   * - 3
     - N/4
     - 512
     - 2048
     - none
     - -55.6 dB
     - -33.2 dB

The widest set cannot reach -45 dB on the first and last few carriers. A
target one third of a grid step from the edge of the grid with a passband of
three quarters of the grid's alias period needs an extrapolating filter, and
even 24 taps leave -43.5 dB there at a noise gain of +24 dB. Rows 1, 2, 4 and
5 of set 3 (and their mirrors 44, 43, 41 and 40) are therefore designed for
the smallest bias within +6 dB of noise gain, and reach -33.2, -38.1, -44.4
and -47.0 dB. Every other row of every set meets -50 dB. Set 3 therefore
misses the limit of -45 dB on carriers 1, 2 and 4 and K - 5, K - 3 and K - 2,
and with the rounding of the datapath also on carriers 5 and K - 6.

The unit test ``make -C dv/unit/chest fi`` sends noise-free symbols through
chest in both modes with the centre held at N/32 + 3 samples, for every set
with two 0 dB paths at the two edges of its span and with one path alone at
each edge. Pilots peak at 1950, and the error of every estimate against the
channel from NumPy is taken relative to the channel's mean power. Sets 0 to 2
measure -45.8 to -50.7 dB on their worst carrier, where the rounding of the
12-bit datapath adds to the designed bias. Set 3 measures -46.9 to -48.4 dB
on every carrier from 48 to K - 49 and down to -30.5 dB at the ends.

Arithmetic
^^^^^^^^^^

The tables hold the taps as 16-bit integers in units of 2\ :sup:`-14`. The
FIR sums the products of the 12-bit grid values and the taps, rounds once at
2\ :sup:`-14` and saturates to 12 bits. Both turns take the top 12 bits of a
24-bit phase in turns (2\ :sup:`24` to the circle) to the shared quarter-wave
sine table and round the product to 12 bits. The phase steps are exact: c x
2\ :sup:`24 - L` per carrier for N = 2\ :sup:`L`, and three times that per
grid carrier.

Tables
^^^^^^

``scripts/gen_chest_coeffs.py`` designs the sets and writes both
``rtl/chest/scv_fi_coeff_pkg.sv`` and ``dv/model/scv_model/fi_tables.py``, so
the block and the model use the same integers. The RTL package stores rows 0
to 22 of each set, and row r above 22 reads row 45 - r with its taps
reversed, because the design is symmetric. The model file holds every row.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - name in ``fi_tables.py``
     - content
   * - ``FI_TAPS``, ``FI_PHASES``, ``FI_SETS``, ``FI_ROWS``
     - 16, 3, 4 and 46
   * - ``COEFF_W``, ``COEFF_FRAC``
     - 16 and 14: a table entry v stands for the tap v x 2\ :sup:`-14`
   * - ``FI_SPAN``
     - span of each set as a fraction of N (1/32, 1/16, 1/8, 1/4)
   * - ``FI_BIAS_DB``
     - worst bias of each set over every row, in dB
   * - ``FI_SPREAD_THR``
     - ``{'2k': (56, 112, 224), '8k': (224, 448, 896)}``, the default
       thresholds 0 to 2 in samples of each mode
   * - ``FI_COEFF``
     - ``FI_COEFF[s][r][i]``, the integer tap i of row r of set s

Cycle budget
^^^^^^^^^^^^

Chest delivers one cell of both branches every four cycles, the beat of the
frequency domain. The FIR of each branch takes four taps per cycle on four
real multipliers per component, so the 16 taps of a cell fit in its beat and
chest keeps the rate of the drain. The drain of a symbol takes the same 4K
cycles whichever set is in use, and the interpolator adds nothing to the
cycle use that ``CYCLES`` reports. ``top-cycles_8k_g32`` measures that figure
against the limit of 85 % of the symbol period.

.. list-table::
   :header-rows: 1

   * - mode
     - cells
     - chest cycles per symbol
     - symbol period, guard 1/32
     - share
   * - 2K
     - 1705
     - 6,820
     - 97,152
     - 7.0 %
   * - 8K
     - 6817
     - 27,268
     - 388,608
     - 7.0 %

The estimate of carrier k needs the grid up to carrier 3(floor(k/3) + 8) of
the symbol coming in, so the first cell leaves only after the first 46 cells of
that symbol have entered, and the same-slot FIFO holds them meanwhile.

Impulse refill
~~~~~~~~~~~~~~

The blanker zeroes the ADC samples of an impulse, and the lost part of the
signal spreads over every carrier of the symbol. ``scv_refill`` sits between
chest and eq and puts it back. For a symbol with blanked instants it holds the
symbol's cells and channel estimates in a one-symbol buffer, decides every cell
once from both branches, rebuilds what each branch received at each blanked
instant from those decisions and the channel estimates, and adds that back to
every cell. The channel estimates pass unchanged, and eq sees the same cell
stream as without the unit.

The framer sends one list of blank records per window, closed by a record with
``last`` set. A window without blanked instants sends the closing record alone
with ``instant`` clear. Each record with ``instant`` set is one ADC-rate sample,
and ``branches`` says which branches were blanked there. Its ``position`` counts 1/64 of a resampled sample from the
window start, and ``phase`` is the total mixing phase at that sample (2\
:sup:`16` is one turn, the mixer multiplies by exp(-j phase)). The list of a
symbol must reach the unit before the symbol's first cell, which the chest
delay of three symbols leaves ample time for. The unit queues up to 512
records and holds ``blank_ready`` low only while 511 are queued, which the
lists of the symbols in flight (at most 64 records each) never reach.

The symbol count of a list is the framer's, which only a reset restarts, so a
list can be matched with its symbol across a re-synchronization. Ctrl's flush
of chest (``chest_flush``, raised at every return to search and retry) also
empties the record queue, together with any record taken in that cycle. The
windows whose lists are lost that way are those that chest skips after the
flush, except the symbol that chest is still sending, which passes
uncorrected if its lookup comes after the flush.

When a symbol's first cell arrives, the unit compares the symbol count of the
oldest queued record with the cell's:

.. list-table::
   :header-rows: 1

   * - oldest record
     - outcome
   * - older symbol
     - record discarded (its symbol never reached the unit)
   * - same symbol, no instant
     - symbol passes through
   * - same symbol, 1 to ``REFILL_MAX`` (64) instants
     - symbol corrected
   * - same symbol, more than 64 instants, or ``overflow`` set
     - symbol passes through uncorrected, and eq's CSI reduction from the
       blank count is all it gets
   * - newer symbol, or queue empty
     - symbol passes through

A symbol that passes through is taken a few cycles after its first cell is
presented (the lookup), and each of its cells leaves in the cycle after it is
taken. It is taken only once the unit has let the previous symbol go, so cells
never overtake each other. Every cell leaves exactly once, in order, with its
header and tag unchanged. A reset empties the record queue and drops the
symbol in the unit, and ``blank_ready`` rises in the second cycle after the
reset ends. After a reset the unit fills its twiddle tables, so a symbol to
be corrected waits at its lookup until the 514th cycle after the reset ends.
A symbol that passes through does not wait.

Arithmetic
^^^^^^^^^^

The correction follows the integer steps below, and the unit test checks them
bit for bit against the model in ``dv/unit/refill/refill_model.py``. N = 2\
:sup:`L` is the FFT size, K the number of active carriers and k = 0 to K - 1
the carrier index of the cell. Products are floored by arithmetic shifts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - step
     - rule
   * - decision
     - z = sum over branches of conj(H) Y and P = sum of abs(H)\ :sup:`2`.
       On each axis the level is alpha + 2r with r counted as in eq's
       decision (abs(z) K\ :sub:`g` >= 256 (alpha + 1 + 2j) P, K\ :sub:`g` =
       round(256 k)), with the sign of z. X = level x round(1024 / k).
       Scattered and continual pilots take X = +-1365 (4/3) by the reference
       bit, TPS cells +-1024 by the sign of Re z, and null cells 0
   * - rebuilt cell
     - V = floor(H X / 256) per branch, in 1/4 of a cell LSB
   * - step per carrier
     - s = ((16 position + 1024 win_offset) x 2\ :sup:`14 - L`) mod 2\
       :sup:`24`, turns in 2\ :sup:`-24`, per instant
   * - twiddle
     - w(p) = cos + j sin from the shared quarter-wave sine table, read with
       the top 12 bits of the 24-bit phase p (2 quadrant bits, 10 index bits),
       Q1.15
   * - first pass
     - a = sum over k of floor(V w(k s) / 2\ :sup:`15`), for every instant
       and every branch in its mask
   * - sample
     - r = round(a / 2\ :sup:`L - 4`), saturated to 18 bits, in 1/128 of a
       cell LSB. This is half the branch's sample at the instant, turned by
       the centre carrier's phase
   * - mirror (low IF)
     - r = r + floor(conj(r) w(m) / 2\ :sup:`15`), saturated, with m = (K s
       - s - 2\ :sup:`9` phase) mod 2\ :sup:`24`, or with 2s in place of s
       for an even K
   * - second pass
     - Y = Y + round(sum over the instants whose mask holds the branch of
       floor(r conj(w(k s)) / 2\ :sup:`15`) / 128), saturated to 12 bits
   * - window frame
     - the whole-sample part of postsync's ramp (``win_offset`` of the tag)
       moves every instant, so positions are compared with the cells in
       the frame set at acquisition

Each ADC-rate instant weighs half a resampled sample, because two ADC
samples make one resampled sample, which is where the factor in the sample
row comes from. Note that the unit does not know the fractional drift of the
ramp or postsync's accumulated CPE, so a drift of a fraction of a sample and,
at low IF, the CPE turn the rebuilt samples slightly. Both would have to
travel with the tag.

Cycle budget and latency
^^^^^^^^^^^^^^^^^^^^^^^^

The unit has three lanes. Each lane keeps a ring of 22 instants (3 x 22
covers ``REFILL_MAX``) and has two complex multipliers, one per branch, that
share the lane's twiddle. Every instant passes its lane's multipliers once per
carrier, so one carrier of a pass takes 22 cycles whatever the number of
instants, and an instant blanked on one branch costs as much as one on both. A corrected symbol takes K trips of the ring
for the first pass, two trips for the sample and mirror steps and K trips for
the second pass, that is 44 (K + 1) cycles. The first pass reads the buffer
behind the writes, so it runs while chest delivers the symbol. A trip whose
carrier is not ready (its decided cell in the first pass, room for its cell
at the output in the second) does no work and costs 22 cycles, which happens
at the start of the first pass and when eq holds the output back.

.. list-table::
   :header-rows: 1

   * - mode
     - refill cycles per corrected symbol
     - symbol period, guard 1/32
     - share
     - symbol period, guard 1/4
     - share
   * - 2K
     - 75,064
     - 97,152
     - 77.3 %
     - 117,760
     - 63.7 %
   * - 8K
     - 299,992
     - 388,608
     - 77.2 %
     - 471,040
     - 63.7 %

The unit works after chest, in parallel with the transforms and the drain of
later symbols, so it adds nothing to the cycle use that ``CYCLES`` reports.
It keeps pace as long as one corrected symbol takes less than a symbol period,
which holds with a margin in every mode and guard. A symbol that arrives
while the unit still works on the previous one waits at chest's output, and
that backpressure reaches the drain, never the time domain.

A corrected symbol's first cell leaves about 22 (K + 2) cycles after its first
cell entered, and its last cell about 44 (K + 1) cycles after. The unit test
(``unit-refill``) measures the figures below. The sink of the stall case
takes a third of the beats, and there some second-pass trips wait for room
at the output.

.. list-table::
   :header-rows: 1

   * - case
     - mode
     - first cell out (cycles)
     - last cell out (cycles)
   * - mixed, reset and flush cases
     - 2K
     - 37,604 to 37,620
     - 75,092 to 75,108
   * - mixed, reset and flush cases
     - 8K
     - 150,068 to 150,080
     - 300,020 to 300,032
   * - stall case
     - 2K
     - 37,604 to 37,621
     - 75,154 to 75,346
   * - stall case
     - 8K
     - 150,072 to 150,079
     - 300,439 to 300,582

The unit therefore adds up to 0.8 of a symbol period at guard 1/32 while
impulses arrive, and a cycle otherwise.

One pass or two
^^^^^^^^^^^^^^^

The architecture allows a second decision pass when one pass leaves more than
1.5 times the clean bit error rate on the use case 3 impulse case. The study
``dv/unit/refill/study_passes.py`` runs the floating-point model of that case
(2K, guard 1/4, 16-QAM, 20 dB, 20-sample bursts 20 dB above the signal once per
symbol period on both branches), blanks as the model does (24 ADC samples a
burst), takes the model's own channel estimates, applies the refill at the
unit's widths and position resolution, and counts bit errors from the soft
values as the checker does. The study blanks both branches at the same
instants, and the limit below is the number of instants up to which a symbol
is corrected. Over 40 seeds (3.87 million bits):

.. list-table::
   :header-rows: 1

   * - run
     - BER
     - against clean
   * - clean
     - 7.4e-6 (28.5 errors)
     - 1
   * - blanked, no refill
     - 1.09e-3
     - 149
   * - one pass, limit 32
     - 6.09e-4
     - 83
   * - two passes, limit 32
     - 6.08e-4
     - 83
   * - one pass, limit 64
     - 8.89e-5
     - 12.1
   * - two passes, limit 64
     - 8.37e-5
     - 11.4

With the channel estimates of the same case without impulses, limit 64 and 20
seeds, one pass gives 2.0 and two passes 1.9 times the clean figure. Neither
count of passes meets the bound, and the second pass gains about 6 %. One
window in seven holds two bursts (48 instants), which a limit of 32 leaves
uncorrected, and that is why the unit lists 64 instants per window. What
remains at 64 comes mostly from the channel estimates, because the blanked pilots reach the temporal and frequency
interpolation of the hit symbol and its neighbours, and no refill after chest
can repair that. The unit therefore has one pass.

Frequency and timing loops
~~~~~~~~~~~~~~~~~~~~~~~~~~

Ctrl updates the loops once per symbol on one shared add-and-shift datapath.
Until the window after the two integer-search windows starts, the
acquisition frequency loop runs on presync's fractional frequency and moves
the r2c NCO, with ``AFC_KP`` and ``AFC_KI`` each widened by two shifts. From
the first symbol pair that postsync reads at the found offset, the combined
CPE drives a second-order tracking loop on the resampler's derotator instead. At that moment the whole output of
the acquisition loop moves into the NCO base word, so the NCO does not step,
and presync's frequency is not used again until the next search. The
handover at lock likewise moves no frequency.

Postsync forms the combined CPE by summing the continual-pilot products of
both branches before taking the angle, each branch at a weight that follows
its own noise. The AGC levels every branch to the same power, so a faded
antenna reaches nearly the pilot power of a clean one while its noise stands
higher by the depth of the fade, and the weight must come from the noise.
Postsync measures it from the two symbols that the products compare. For
branch b, let y be the continual pilots of this symbol and p those of the
previous one, as cells after the rescale and the timing ramp. The pilot pass
sums per quarter band q (the quarters of the span below)

* Z\ :sub:`q` = sum of y conj(p) / 64, each component rounded (halves
  upward) before it is summed,
* P = sum of abs(y)\ :sup:`2` / 64 + sum of abs(p)\ :sup:`2` / 64 over the
  whole list, each term rounded the same way.

After the pass the CORDIC takes the magnitudes abs(Z\ :sub:`q`) and the
magnitude of P as a real vector, so all of them carry the CORDIC gain of about
1.6468. With Q the sum of the four quarter magnitudes, postsync forms

* S = 2Q, N = P - 2Q (1 where P - 2Q < 1), R = P + 2Q,
* the level v\ :sub:`b` = L(S) - L(N) - L(R) in eighths of an octave, where
  L(x) = 8m + f for x >= 1 with its leading one at bit m and f the three bits
  below it (0 where bits run out), and L(0) = 0,
* d\ :sub:`b` = max(v) - v\ :sub:`b` and the shift s\ :sub:`b` = 0 for
  d\ :sub:`b` < 8, otherwise floor((d\ :sub:`b` + 4) / 8) up to 15.

The quarter sums of branch b enter the combined sums of the same symbol as
Z\ :sub:`q` shifted right arithmetically by s\ :sub:`b`. Here N is the noise of
the pair, the sum of abs(y - p e\ :sup:`jφ`)\ :sup:`2` / 64 with the best
phase φ of each quarter. For pilots of amplitude a and noise power
σ\ :sup:`2`, S / (N R) is proportional to
a\ :sup:`2` / (σ\ :sup:`2` (2a\ :sup:`2` + σ\ :sup:`2`)), the mean of the
products over their noise power, which is their maximal-ratio weight. The branch with the higher level always keeps its full weight, and two
branches with equal noise keep equal weights unless their measured levels lie
an octave or more apart. For example, with noise 30 dB below the clean
antenna's signal on both antennas, a branch 25 dB down enters with about
2\ :sup:`-8`, one 16 dB down with about 2\ :sup:`-5`, and an antenna that
receives only noise with about 2\ :sup:`-11`. The weights come from the symbol
itself, so they hold for the first pair after a restart as well, which in 2K
with an integer offset of 0 gives the first rate preload. At equal weights the
noise of a faded or dead antenna can turn that pair's slope past the preload
threshold of 512, and the pilot-store fill would then start at a wrong rate.
The pilot phase slope and the pilot correlation of the lock rule come from the
same weighted sums. The preloads, the entry test of "Delivery" and the jump
flag below take the combined CPE.

A timing slope that the ramp leaves in turns the products within each quarter
band, and that turn counts as noise in N. The weights therefore move towards
equal while the slope is large. For example, 100 ppm in 2K at guard 1/4 turns
a quarter band by 0.05 turn before the first preload, which reads like noise
23 dB below the pilots.

Two cases check the weights (``unit-postsync``). With one branch dead and no
timing error, every valid slope must stay below 512 in magnitude (scenario
``2k_dead``). With noise 30 dB below the clean signal on both antennas and one
antenna 25 dB down (branch 1) or 16 dB down (branch 0), every valid slope and
drift must lie within one standard deviation of the clean branch alone (over
400 noise draws) of what the clean branch alone gives on the same draw, widened
by the bench's rounding tolerance (64 for the slope, 28 for the 2K drift)
(scenario ``2k_faded``).

Every CPE that postsync reports (``cpe`` of each branch and ``cpe_combined``)
is the phase at the band centre, carrier (K - 1)/2. A pilot sum turns with the
phase at the centroid of the pilots it holds, and a sampling-rate offset turns
each pilot in proportion to its distance from the centre. Postsync therefore
takes the slope's share at the centroid off the angle of every sum::

    CPE = angle - slope x (C - (K - 1)/2) / (U - L)

Here C is the mean carrier index of the continual pilots that the pilot pass
reads, and L and U are the means of those at or below the centre and of those
above it, the two halves that the slope is measured between. The ratio is
formed anew in every pilot pass from the list as loaded, and it reads 0 when either
half holds no pilot. The branch weights scale whole branches, so they do not
move the centroid. For example, a 2K list with C = 678.9, L = 330.2 and
U = 1273.8 gives a ratio of -0.183, and without the correction a slope of 6554
(0.1 turn) would shift the CPE by -1202. The correction uses the slope exactly
as the result reports it, so a saturated slope leaves part of the share in. When
``slope_valid`` is 0, both CPEs, the slope and the drift read 0.

Postsync turns the cells of each branch back by that branch's own
accumulated CPE before they leave for chest. The accumulated CPE is the sum of
the branch's raw pilot angles (before the band-centre correction) over the
symbols that compared with their previous one, including the symbol itself. It
restarts at 0 on a symbol that cannot compare, and such a symbol is not
turned. The TPS differential products are formed from the turned cells, and a
symbol that cannot compare forms none.

A symbol compares with the previous symbol only when postsync took the window
of the previous symbol count last, with the same mode and integer offset,
after the last flush that stopped the framer, and the symbol has no restart
flag. Ctrl flushes chest (``chest_flush``) at every return to search, retry
and disable, and all but the retry also stop the framer. A retry keeps the
framer running, so its windows stay consecutive windows of one acquisition and
keep their pairs. The integer search pairs two searched windows by the same
rule, except that it compares the integer offsets of the framer's tags and
ignores the restart flag. The framer counts every window it starts, and only a
reset restarts the count. A window that is aborted (by a return to search or a
sample gap) or dropped as an overrun therefore leaves a gap in the counts, and
the window after it cannot compare. A window framed before a flush that
stopped the framer, including one that postsync holds when the flush comes,
reports ``slope_valid`` and ``int_valid`` as 0 and is never the previous
window of a later one (``unit-postsync``, scenario ``2k_resync``). A window
that postsync holds when the flush comes still sends all its cells and TPS
products. For example, a ``CTRL.RESYNC`` during the integer search at 2K
aborts count 2, and count 3, the first window of the new acquisition, reads
its slope, CPE and drift as 0 and starts the integer search as after an
enable. Such a flush also sets the accumulated drift of the timing ramp back
to 0.

The rule is linear in the slope. For a pure sampling-rate offset, a pure
frequency offset or both, every reported CPE must stay within 160 of the
applied common phase up to a slope of 0.12 turn (7864), in units of
2\ :sup:`-16` turn (``unit-postsync``, scenarios ``2k_rate`` and
``8k_rate``). Beyond that the spread of the pilot phases across the band adds
an error that grows with the cube of the slope. The ratio assumes pilots of
equal power, so a strongly frequency-selective channel moves the true centroid
and leaves part of the share in.

The tracking loop starts in gear 1, because presync has already brought the
frequency close, and narrows by one gear after every four symbols. Its drift
estimate stays at zero until it leaves gear 1, because the offset left by
presync is a step. A symbol whose CPE is larger than 1024 (in units of
2\ :sup:`-16` turn, about 0.1 rad) puts the loop back into the widest gear, so
a frequency step or a drift during tracking is followed. A CPE above 4096
(about 0.4 rad) is taken as a step, which moves the derotator without changing
the drift estimate. The shifts below are subtracted from the ``CFG_LOOPS``
fields and stop at 0. With the reset values the widest gear corrects a step
almost fully on the next symbol, and the last gear has a time constant of
about 16 symbols.

.. list-table::
   :header-rows: 1

   * - gear
     - symbols
     - proportional shift
     - integral shift
     - pre-filter coefficient
   * - 0
     - 4
     - ``AFC_KP`` - 4
     - ``AFC_KI`` - 7
     - 1
   * - 1
     - 4
     - ``AFC_KP`` - 3
     - ``AFC_KI`` - 6
     - 1/2
   * - 2
     - 4
     - ``AFC_KP`` - 1
     - ``AFC_KI`` - 2
     - 1/2
   * - 3
     - from then on
     - ``AFC_KP``
     - ``AFC_KI``
     - 1/4

Postsync marks a symbol as jumped when the angle of its combined pilot sum
differs from that of the previous symbol, modulo one turn, by more than 256
plus three times the running mean of such differences (same units). The angle
is taken without the centre correction above, because the flag is decided
before the slope is final. The running mean starts at 512 after every restart
of the pilot history and moves by a quarter of the way to each new difference,
or to the limit for a jumped symbol, so that the loop's own corrections after
a step are not all taken for further jumps. A jumped symbol is a frequency
step inside its window, so its pilots are kept out of the pilot store and it
is not delivered (a gap in the symbol counts of ``tuser`` without the drop
flag).

The sampling-rate error comes from the pilot phase slope, the phase difference
between the lower and the upper half of the continual pilots from one symbol
to the next. It reads true up to half a turn, which an 8K symbol reaches at
about 1.2 samples of timing drift (about 117 ppm at guard 1/4). The quarter
bands of the same pilots resolve the turn, so up to 2.4 samples of drift per
symbol (for example +-234 ppm at 8K, guard 1/4) the slope saturates with the
right sign instead of wrapping.

Postsync also reports the timing drift itself as ``drift``, in
2\ :sup:`-14` sample per symbol, whatever the pilot list. We do not take it
from the slope, for two reasons. The slope depends on the list, because the
half-band centroids it is measured between lie U - L carriers apart (see the
CPE rule above). And a clock offset attenuates the pilots towards the band
edges (each carrier's phase turns across its own window), which pulls the
effective half-band centroids inwards. In a NumPy model of that attenuation
on the 8K test list, the slope at 117 ppm stands for only 0.89 of the drift
that U - L predicts. The drift is therefore taken from the span, the turn
from the lowest to the highest quarter band of the continual pilots, formed as
the sum of the three steps between adjacent quarters. The quarters split the carriers at (K - 1)/4, (K - 1)/2 and
3 (K - 1)/4 (rounded down), and a pilot on a split belongs to the quarter
below it. Each step stays within half a turn up to about 2.4 samples of drift
per symbol, so the span does not wrap within the range of the word. The
outer quarter centroids move much less, and in the same model the span reads
0.97 of the drift at 117 ppm and 0.99 at 60 ppm, with about the noise of the
slope. A drift of d samples per symbol turns the outer quarter centroids,
T - B carriers apart, by d (T - B) / N turn. The scale N / (2 (T - B)) is
formed in every pilot pass from the carrier offsets of the pilots in the two
outer quarters, as a quotient with 14 fraction bits that saturates at 4, and
``drift`` is the span times half that scale, rounded and held within +-32767.
It reads 0 when either outer quarter holds no pilot. For example, the
standard's 2K list (T - B = 0.658 N) gives a scale of 0.760, and a drift of
0.1 sample per symbol reads as a span of 4309 and a drift of 1638. The drift
must stay within 80 LSB of the drift applied, in flat channels with the slope
up to 0.12 turn (``unit-postsync``, scenarios ``2k_rate`` and ``8k_rate``).
With the pilot amplitudes of a 117 ppm offset in 8K it must stay within 80 LSB
plus 4 % of the drift applied, up to 1.2 samples per symbol (scenario
``8k_edge``).

A drift of d samples per symbol is a rate error of d / (N + Ng). The first
valid drift after the integer search preloads the resampler rate with
2\ :sup:`17`/(N + Ng) rate LSB per drift LSB. Ctrl forms the guard's factor
N / (N + Ng) on its loop datapath as a product of four shift-and-add terms,
which is within 2\ :sup:`-32` of it at guard 1/4. The rate change reaches the
resampler while the next window is already being framed, so the drift of
the result that follows the preload still reads the old rate and is dropped.
The first valid drift of a result at least two symbol counts after the
preload goes into the rate in the same way, as a second shot. After a preload
from a pair that was not steep, the second shot, like the second and last
preloads of "Acquisition timeline", takes half the drift. Both pairs then
measure the same small rest, and a 2K pair at 15 dB scatters by about 490 LSB
of slope, so taking half averages the two pairs, where the whole drift would
leave the second pair's noise in the rate. After a steep pair the rest is
mostly what the saturated or attenuated slope left, and the next preload or
shot takes the whole drift. After either shot the ramp predicts the drift
that the shot took (``drift`` / 16 in ``timing_drift``, in 2\ :sup:`-10`
sample, halved with the shot) for the one symbol framed before the shot took
effect, and the next result ends that prediction and its own drift is
dropped, so the pilot store sees no timing step. In the example of
"Acquisition timeline" the preload is taken from the result of symbol 4, the
second shot from the result of symbol 6, the drift of symbol 7 is dropped,
and the timing loop takes over from symbol 8. When the first slope is too
small for a preload (see "Acquisition timeline"), neither shot is taken. The
timing loop follows the drift with ``TIM_KP`` widened by two shifts and
``TIM_KI`` widened by four until lock, and with the configured gains from
then on.

With the mode and guard known (``BLIND`` = 0), a search that follows a failed
attempt (the same condition that widens the integer search) starts from a
stepped resampler rate, because at 8K a clock offset near
200 ppm slips the guard copy by about 1.6 samples per symbol, which leaves too
little of the guard correlation for presync. The first attempt and every
search after a loss of lock keep the rate that was reached before, and so does
every blind search, because a blind receiver that has lost its signal must
find a returning one at the learned rate within the relock bound. Blind 8K
acquisition therefore covers about +-100 ppm only.

.. list-table::
   :header-rows: 1

   * - retry count
     - resampler rate at the start of the search
   * - 0
     - unchanged
   * - 1
     - nominal + 150 ppm
   * - 2
     - nominal - 150 ppm
   * - 3
     - nominal, +150 ppm and -150 ppm in turn, one per search

Configuration
-------------

The configuration exists twice. Firmware writes the shadow copy at
``0x100`` to ``0x128``. Setting ``CTRL.COMMIT`` requests the update. The active
copy (read back at ``0x180`` to ``0x1A8``) takes the shadow values on the next
symbol-boundary strobe of the framer, and ``CTRL.COMMIT`` reads 1 until then.
The framer snapshots the per-symbol fields (constellation, alpha, soft-bit
width, data-cell count of the symbol's mode, parity and the frequency
interpolator choice) into the symbol tag at the window start, so each symbol
is processed with one configuration from the FFT to the output ports.

While no symbol is being framed (receiver disabled, searching, or without
samples) the framer issues the boundary strobe every 4096 ``clk`` cycles, so a
commit always takes effect within 4096 cycles plus one symbol period.

A committed change of ``blind``, ``mode``, ``guard``, ``input_zif``,
``afc_tuner``, ``iq_enable``, ``notch_enable``, ``blank_enable``, ``blank_pre``
or ``blank_post`` makes an enabled receiver re-synchronize from search. Symbols that have not left the
channel estimator when the re-synchronization starts are discarded. Symbols
whose last cell has reached the deinterleaver leave whole, and a symbol still
entering it is refused whole. Other fields take effect with the next framed
symbol and no symbol is lost.

A commit written in the same cycle as a boundary strobe applies at the
following strobe. Shadow writes made while a commit is pending, including one in
the strobe cycle itself, are included in it.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. A register access
has no wait state, and a read returns the value the register held in the
setup phase. Byte lanes with ``pstrb`` low keep their old value. Bits
without a field read 0 and ignore writes. ``pprot`` is accepted and ignored. A
write to a read-only register other than a statistic is ignored and answers
``pslverr``. An access to an unmapped address answers ``pslverr``, a read returns
0 and a write changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5C0F0100
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``COMMIT`` (write 1 to request, reads 1 while
       pending, a write of 0 has no effect), [2] ``RESYNC`` (write 1 to restart
       from search, reads 0)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [3:0] sequencer state (see below), [4] ``LOCKED``, [5] mode in use, [7:6] guard in
       use (both 0 after a reset, the configured mode and guard from the end
       of AGC settling until one is found, held while disabled), [8] ``ADC_RESET``, [9] commit pending, [10] ``TABLES_FREE``, [11]
       TPS FIFO empty, [13:12] AGC saturated per branch, [16:14] notch locked
       branch 0, [19:17] notch locked branch 1
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``LOCK``, [1] ``LOSS``, [2] ``OVERRUN``, [3] ``GAP``, [4]
       ``CELL_COUNT``, [5] ``OUTBUF_DROP``, [6] ``MON_DROP``, [7]
       ``TPS_OVERFLOW``, [8] ``TPS_AVAIL`` (level, set while the TPS FIFO holds
       a bit, not cleared by writing)
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x014
     - ``TPS_FIFO``
     - RO
     - 0
     - a read pops one entry: [0] raw bit, [8:1] symbol count [7:0], [9]
       ``START``, first bit of a new acquisition (see TPS), [31] valid. An
       empty FIFO reads 0
   * - 0x020
     - ``FREQ``
     - RO
     - 0
     - total frequency correction in r2c NCO units, signed, positive when the
       received spectrum lies above nominal
   * - 0x024
     - ``RATE``
     - RO
     - 0
     - the resampler's step less 2, in samples of the 2x stream per output and
       units of 2\ :sup:`-30`, negative when the ADC clock runs slow against
       the transmitter
   * - 0x028
     - ``INT_OFFSET``
     - RO
     - 0
     - integer frequency offset in carriers, signed 9 bits sign-extended to
       32, positive when the received spectrum lies above nominal
   * - 0x02C
     - ``ACQ``
     - RO
     - 0
     - [7:0] acquisition time of the last acquisition that delivered, in
       symbol periods of the mode found, rounded to the nearest and saturated
       at 255 (see "Acquisition timeline"), [15:8] failed attempts before the last lock (0 to
       3, 3 meaning three or more), [31:16] locks that followed the end of an
       earlier lock without a disable between, counted since reset
   * - 0x030
     - ``MER``
     - RO
     - 0
     - MER of the last complete symbol's data cells, unsigned, 1/16 dB,
       saturated at 0xFFFF (which is also the reading for an error-free
       symbol)
   * - 0x034
     - ``MER_SYMBOL``
     - RO
     - 0
     - [15:0] symbol count of that symbol
   * - 0x038
     - ``CYCLES``
     - RO
     - 0
     - processing cycles used by the last symbol, from the end of its window
       to the end of its drain and CIR transform
   * - 0x03C
     - ``CYCLES_MAX``
     - stat
     - 0
     - largest ``CYCLES`` reading taken since it was cleared
   * - 0x040
     - ``CLIP0``
     - stat
     - 0
     - counts every ADC sample of an enabled receiver in which a word of
       branch 0 is at a rail
   * - 0x044
     - ``CLIP1``
     - stat
     - 0
     - counts every ADC sample of an enabled receiver in which a word of
       branch 1 is at a rail
   * - 0x048
     - ``OVERRUNS``
     - stat
     - 0
     - symbols dropped at the framer
   * - 0x04C
     - ``OUTBUF_DROPS``
     - stat
     - 0
     - symbols dropped at the output buffer
   * - 0x050
     - ``CELL_ERRORS``
     - stat
     - 0
     - symbols dropped for a data-cell count mismatch
   * - 0x054
     - ``MON_DROPS``
     - stat
     - 0
     - monitor cells dropped
   * - 0x058
     - ``DELIVERED``
     - stat
     - 0
     - symbols delivered whole
   * - 0x05C
     - ``GAPS``
     - stat
     - 0
     - gap events
   * - 0x060
     - ``SPREAD``
     - RO
     - 0
     - [11:0] measured delay spread in samples, [13:12] frequency interpolator
       set that the measured spread selects (the set in use with ``FI_AUTO``)

``STATUS[3:0]`` reads the sequencer state: 0 idle, 1 AGC settling, 2 search,
3 coarse frequency, 4 FFT start and integer search, 5 integer offset taken, 6
pilot-store fill, 7 tracking, 8 tuner settling (after 4 and before 5 with
``AFC_TUNER``), 9 retry. ``LOCKED`` is set only in tracking.

Statistics (``stat``) are 32-bit saturating counters, cleared by any write,
whatever its ``pstrb``, without ``pslverr``. An
event in the cycle of the clearing write leaves a counter at 1, and
``CYCLES_MAX`` at 0. An access to an
address that is not a multiple of 4 answers ``pslverr``.

Shadow configuration, with the active copy at offset + 0x80 (read-only):

.. list-table::
   :header-rows: 1
   :widths: 10 16 18 56

   * - offset
     - name
     - reset
     - fields
   * - 0x100
     - ``CFG_MODE``
     - 0x0000001C
     - [0] ``BLIND``, [1] ``MODE`` (0 2K, 1 8K), [3:2] ``GUARD`` (0 1/32, 1
       1/16, 2 1/8, 3 1/4), [4] ``INPUT_ZIF`` (0 real low IF, 1 complex zero
       IF), [5] ``AFC_TUNER``, [6] ``PARITY``
   * - 0x104
     - ``CFG_DEMAP``
     - 0x00000012
     - [1:0] ``CONSTEL`` (0 QPSK, 1 16-QAM, 2 64-QAM), [3:2] ``ALPHA`` (0
       non-hierarchical, 1 alpha 1, 2 alpha 2, 3 alpha 4), [4] ``SOFT4``
       (0 3-bit, 1 4-bit soft bits)
   * - 0x108
     - ``CFG_FRONT``
     - 0x55064020
     - [0] ``IQ_ENABLE``, [1] ``BLANK_ENABLE``, [5:2] ``BLANK_FACTOR``, [6]
       ``NOTCH_ENABLE``, [15:8] ``AGC_TARGET``, [19:16] ``AGC_SHIFT``, [22:20]
       ``DC_TRIM``, [26:24] ``BLANK_PRE``, [30:28] ``BLANK_POST``
   * - 0x10C
     - ``CFG_CELLS``
     - 0x17A005E8
     - [12:0] data cells per 2K symbol, [28:16] data cells per 8K symbol
   * - 0x110
     - ``CFG_CHEST``
     - 0x00000036
     - [0] ``FI_AUTO``, [2:1] ``FI_SET``, [7:4] ``NOISE_SHIFT`` (the
       per-carrier noise average of eq moves by 2\ :sup:`-NOISE_SHIFT` of the
       error per symbol)
   * - 0x114
     - ``CFG_SPREAD01``
     - 0
     - [11:0] threshold 0, [27:16] threshold 1, in samples of the 8K mode
   * - 0x118
     - ``CFG_SPREAD2``
     - 0
     - [11:0] threshold 2, in samples of the 8K mode
   * - 0x11C
     - ``CFG_LOOPS``
     - 0x00008484
     - [3:0] ``AFC_KP``, [7:4] ``AFC_KI``, [11:8] ``TIM_KP``, [15:12]
       ``TIM_KI``, each a right shift
   * - 0x120
     - ``CFG_TIMING``
     - 0x04000000
     - [15:0] ``TUNER_SETTLE`` in units of 1024 cycles, [31:16] ``STARVE`` in
       units of 64 cycles (0 turns starvation detection off)
   * - 0x124
     - ``CFG_LOCK``
     - 0x00000042
     - [3:0] ``LOCK`` symbols, [7:4] ``LOSS`` symbols
   * - 0x128
     - ``CFG_R2C``
     - 0x00540CC4
     - [11:0] ``LEVEL_TARGET``, [19:16] ``NOTCH_LOCK``, [23:20]
       ``NOTCH_RELEASE``

Reset values give 2K, guard 1/4, zero IF, 64-QAM non-hierarchical with 4-bit
soft bits, AGC target 0x40 and shift 6, 1512 and 6048 data cells, the widest
frequency interpolator, a level target of 3268 and notch shares of 1/16 and
1/32.

With ``FI_AUTO`` set, each symbol uses the frequency interpolator set chosen
by the last measured delay spread: set 0 below threshold 0, set 1 below
threshold 1, set 2 below threshold 2 and set 3 otherwise. The thresholds count
samples of the 8K mode and a 2K spread counts four times before the compare,
because the sets are fractions of the grid's alias period (N/3 samples). One
set of thresholds therefore serves both modes, and a mode change needs no
rewrite. For example, threshold 1 at 400 selects set 1 for an 8K spread of 399
samples or a 2K spread of 99. ``SPREAD`` reads the spread in samples of the
symbol's own mode.

``AGC_TARGET`` is the wanted RMS level of the ADC input in units of 8 LSB of a
12-bit ADC word. At zero IF the level is that of the complex sample I + jQ, so
each component settles 3 dB below it. ``BLANK_FACTOR`` sets the blanker
threshold at ``BLANK_FACTOR``/2 times the tracked envelope, with a floor of 4
ADC LSB. The tracked envelope is the running mean of the sample's L1 magnitude
(weight 2\ :sup:`-10` per sample, a sample above the threshold counted at the
threshold). It is preset to ``AGC_TARGET`` while the receiver is disabled and
on the first sample after an enable. At low IF a clean signal crosses it too (about 1.6 % of its
samples at 6, 0.14 % at 8).

The AGC measures the mean of I\ :sup:`2` + Q\ :sup:`2` (I\ :sup:`2` alone at
low IF) over blocks of 256 ADC samples. ``agc_word`` moves by (T - P) /
2\ :sup:`AGC_SHIFT + 6`, where P is the block's mean power and T =
(8 ``AGC_TARGET``)\ :sup:`2`, both in ADC LSB squared. The word reads 2048
after a processing-domain reset, holds while the receiver is disabled and moves
only at the end of a measured block. Once a block's power is within 1/16 of
the target power, the word holds (that block still moves the word by its
error) until two blocks in a row miss the target
power by more than 1/4 on the same side. A disable leaves that hold, so the
first block after an enable always moves the word by its error. When a block clips with the word at 0 or
4095, ``STATUS`` shows the branch as AGC saturated until a block ends without
that condition. The word then stays at its limit, ``CLIP0`` or ``CLIP1`` counts
every ADC sample of an enabled receiver in which a word of the branch is at a
rail, and the samples keep flowing, so the receiver carries on with the
clipped signal.

The impulse blanker compares the L1 magnitude of each sample (abs(I) +
abs(Q) at zero IF, abs(I) at low IF, after DC removal) with the threshold. A
sample exactly at the threshold is not above it. With ``BLANK_ENABLE`` set, the blanker zeroes
and flags runs of samples around an impulse, because a noise burst 20 dB above
the signal still has samples under the threshold, and each of those would pass
with its impulse in it. We walk the samples of a branch in order:

* a sample above the threshold is accepted when at least one of the next 3
  samples is also above it, or when it lies at most ``BLANK_POST`` samples
  after the last accepted sample;
* every sample from ``BLANK_PRE`` samples before to ``BLANK_POST`` samples
  after an accepted sample is zeroed (both components) and flagged.

A sample above the threshold that is not accepted passes unchanged. For
example, with both counts at 5 and samples 100, 101, 104 and 112 above the
threshold and none other nearby, samples 100, 101 and 104 are accepted, 95 to
109 are zeroed, and 112 passes because none of 113 to 115 is above the
threshold and it lies 8 samples after sample 104.

The look-ahead comes from a delay line of a fixed 11 samples (7 for the largest
``BLANK_PRE`` and 3 for the confirmation) in each branch, so the counts never
shift the sample stream. After a processing-domain reset the first 11 samples
leave the front as zeros without a flag. A committed change of either count
re-synchronizes the receiver (see configuration).

The flag travels with the sample, the guard correlator ignores flagged samples,
and the number of samples of an FFT window in which either branch was blanked
enters the symbol's tag, saturating at 1023. The framer also lists each blanked
ADC sample with its exact position for the impulse refill (see blanked
instants below).

The confirmation is there for low IF. There a clean signal at ``BLANK_FACTOR``
8 crosses the threshold about 7 times per 2K symbol period (5,120 ADC
samples), and without it each crossing would start a run of 11 samples. The
table gives the rule on the ADC words of ``top-bad_impulse_2k`` (zero IF) and
``top-impulse_lowif_2k`` and of the same two cases without impulses, with
``BLANK_FACTOR`` 8 and both counts at 5, both branches (170 and 172 bursts of
20 samples at +20 dB). The span is the number of samples after a crossing in
which a second one confirms it. False runs are counted from the 5,000th
sample on, after the envelope has settled on the signal.

.. list-table::
   :header-rows: 1

   * - input
     - span
     - bursts fully flagged
     - burst samples missed
     - mean run
     - false runs per symbol and branch
   * - zero IF
     - none
     - 170
     - 0
     - 29.7
     - 0.118
   * - zero IF
     - 1
     - 168
     - 3
     - 29.4
     - 0
   * - zero IF
     - 2
     - 169
     - 1
     - 29.6
     - 0
   * - zero IF
     - 3
     - 170
     - 0
     - 29.7
     - 0
   * - low IF
     - none
     - 172
     - 0
     - 32.0
     - 6.84
   * - low IF
     - 1
     - 144
     - 95
     - 28.9
     - 0.023
   * - low IF
     - 2
     - 164
     - 28
     - 30.0
     - 0.070
   * - low IF
     - 3
     - 168
     - 9
     - 30.4
     - 0.076

The block uses a span of 3. The table comes from ``make -C dv/unit/front study``,
which tracks the envelope in floating point.

At low IF the bursts are band-limited and clip the ADC, and a few of their
samples lie under the threshold more than ``BLANK_POST`` samples from the last
accepted one, which leaves 9 of 3,440 burst samples unflagged at a span of 3.
With the reset counts of 5 and 5 a 20-sample burst costs a run of about 30
samples per branch.

The level normalization at the end of r2c scales each branch so that the mean
of abs(re) + abs(im) of its output settles within a few percent of
``LEVEL_TARGET`` (3268 puts the RMS of each component near 2\ :sup:`11`, the
level the FFT rescale assumes).
The loop works on every sample of the 2x stream (one per ADC sample) after
the notches, with y = g x and g += g (``LEVEL_TARGET`` - (abs(Re y) +
abs(Im y))) 2\ :sup:`-24`, so its time constant is about 2\ :sup:`24` /
``LEVEL_TARGET`` samples (0.28 ms for the reset value). It follows fading but
stays steady across a symbol. In detail, g is held with 20 fraction bits,
the product uses g truncated to 12 fraction bits, y is rounded half up and
saturated to the 16-bit sample, and the step is the product of that
truncated g and the error, shifted down by 16 bits with the floor taken, in
units of 2\ :sup:`-20`. The gain is clamped to 1/64 to 64 less 2\ :sup:`-12`,
holds on blanked samples, starts at 1 when the receiver is enabled and stays
at 1 while it is disabled. A return to search, a resynchronization and the AGC
settling leave it running.

Each of the three notches of a branch compares the mean L1 magnitude of its
input with that of its output, both averaged over about 256 samples, once per
sample of the 2x stream. We call the input level's excess over the output
level, as a share of the output level, the notch's excess. A searching notch
whose excess rises above 2\ :sup:`-NOTCH_LOCK` becomes pending. A pending
notch tracks with the small angle step but still passes its input unchanged.
It locks once its excess has stayed above 2\ :sup:`-NOTCH_RELEASE` for 2048
samples in a row, and it goes back to searching as soon as the excess falls to
that share or below. A locked notch releases only after 4096 samples in a row
with the excess at 2\ :sup:`-NOTCH_RELEASE` or below, so a short dip does not
release it. With the reset values a notch becomes pending when it removes
about 1/16 of its input level and releases below 1/32. A larger shift makes
locking easier. ``NOTCH_RELEASE`` should be larger than ``NOTCH_LOCK``, or a
pending notch can fall back at once. A notch after the first one of its branch
drops out (searching, with its levels cleared) while the notch before it is
not locked.

The front removes a DC offset from each ADC component with a first-order loop
whose gain starts at 2\ :sup:`-12` when the receiver is enabled and halves each
time the number of samples since then doubles, from 2\ :sup:`13` samples on,
down to 2\ :sup:`-(17 - DC_TRIM)`. The count restarts when the receiver is
enabled again or reset, and the estimate holds on samples above the blanker
threshold (it still counts them). Samples that a run zeroes without being
above the threshold move it. With ``DC_TRIM`` at 0 the last gain 2\ :sup:`-17`
applies from 2\ :sup:`17` samples on. A larger ``DC_TRIM`` stops the gears
earlier and follows a drifting offset faster (values above 5 act as 5, which
keeps the loop at 2\ :sup:`-12`).

At zero IF the estimate also carries the content of the carriers next to the
ADC's 0 Hz, because their modulation has power there, and the error comes back
on those carriers as an additive term. Up to the last gear the loop is close to
a running mean since enable, and after M useful periods (Tu) of averaging the
error is at most about 1/M of one carrier's power. The last gear
2\ :sup:`-17` averages about 2\ :sup:`18` samples, which keeps the error near
-20 dB of a carrier in 2K (the carrier offset and the guard move it by a few
dB) and 6 dB higher in 8K, whose carriers lie four times closer. Most of it
lands on the carrier nearest 0 Hz and less on the one on the other side (in 2K
carriers 852 and 851 for a carrier offset between 0 and 0.5 of a spacing).
Another gear schedule would not help, because no estimate that ignores the
data averages better than the running mean. Eq's noise states take the error
as noise, so those two carriers are weighted down until it has fallen. On the
monitor stream of ``top-two_paths_csi_2k_g4`` (first acquisition, 30 dB,
carrier offset 0.36) carrier 852 reads a CSI of 3 to 6 and carrier 851 16 to
36 over the first 13 delivered symbols, while the other carriers read about
65, and up to 4 soft values per symbol round to 0 on those two carriers.

Note that at a frequency offset of exactly zero the centre carrier falls on 0
Hz of the ADC, and the mean of its scattered pilot (a third of a carrier's
amplitude) is removed with the offset.

With ``IQ_ENABLE`` at zero IF the front corrects a gain mismatch of up to
+-1 dB and a phase error of up to +-5 degrees between the I and Q arms of
each branch. From 60,000 ADC samples after enable the image of a full-band
signal lies at least 40 dB below it. The correction is off at low IF.

With ``PARITY`` = 0 a symbol whose count is even uses the symbol permutation in
the even-symbol direction, and with ``PARITY`` = 1 the odd-symbol direction.
Firmware sets ``PARITY`` once it has found the frame alignment from the TPS
bits.

Blanked instants
----------------

The impulse refill rebuilds the samples that the blanker zeroed, so it needs
to know where on the resampled grid each zeroed ADC sample lies and, at low
IF, how it was mixed. The framer in ``scv_fft`` sends this as a list per FFT
window on a valid/ready stream of ``scv_blank_rec_t`` (ports ``blank_valid``,
``blank_ready`` and ``blank_rec`` of ``scv_fft``). The stream is internal to
``scv_demod``, but its contents are fixed here because the refill and its
tests are written against them.

Each blanked ADC sample is one instant. Both branches share the ADC clock,
the mixer frequency and the resampler's timing, so an ADC sample blanked on
both branches is one instant with one position and one phase. We follow it
through the chain as follows.

* Output m of r2c (the 2x stream, one sample per ADC sample) is centred on ADC
  sample m - 110. The delay is half of the 87-tap halfband plus half of the
  137-tap channel filter, less one because the halfband keeps the odd samples.
  Samples are counted from 0 when the receiver is enabled.
* The r2c mixing phase of ADC sample k is the top 16 bits of
  k (S + ``nco_freq``) modulo 2\ :sup:`24`, where S is 2\ :sup:`22` at low IF
  and 0 at zero IF. It restarts from 0 with the enable.
* Resampled output n interpolates the 2x stream at t\ :sub:`n` = j - 3 +
  mu\ :sub:`n`, in 2x samples, where j is the input that completes the
  output's taps and mu\ :sub:`n` its fraction. The resampler starts with
  j = 0 and mu = 0, and t\ :sub:`n+1` = t\ :sub:`n` + R, with R the rate word
  divided by 2\ :sup:`30`. The derotator phase of output n is the top 16 bits
  of n ``derot_freq`` modulo 2\ :sup:`24` while ``derot_freq`` is constant.
* The instant of 2x sample m belongs to the output n with
  t\ :sub:`n` <= m < t\ :sub:`n+1`.

In a window whose first sample has the resampled-sample index W and whose
length is N, the instant's position is

  P = floor(64 (n - W) + 32 (m - t\ :sub:`n`))

in 1/64 of a resampled sample, and the instant belongs to the window when
0 <= P < 64 N. A 2x sample is half a resampled sample, so its 32 units plus
the Farrow fraction give the 6 fractional bits. For example, with R = 2 exactly
and mu = 0 throughout, the two ADC samples of output W + 5 sit at P = 320 and
P = 352. The phase of the instant is the mixing phase of its ADC sample plus
the derotator phase of output n, modulo 2\ :sup:`16`, so 2\ :sup:`16` is a
full turn and the signed field covers +-pi. At low IF, zeroing a real sample
removes x + x* exp(-j 2 phi) from the resampled stream, where x is the wanted
component at the instant and phi this phase. At zero IF the phase is carried
but has no mirror term to describe.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - field
     - width
     - meaning
   * - ``count``
     - 16
     - symbol count of the window, as in its tag
   * - ``instant``
     - 1
     - the record carries an instant (clear only on the lone closing record
       of a window without instants)
   * - ``branches``
     - 2
     - mask of the branches blanked at the instant (bit b for branch b)
   * - ``position``
     - 19
     - P as defined above
   * - ``phase``
     - 16
     - total mixing phase, signed, 2\ :sup:`16` a turn
   * - ``overflow``
     - 1
     - on the last record, set when more than ``REFILL_MAX`` instants fell in
       the window or the window could not be recorded
   * - ``last``
     - 1
     - last record of the window's list

Every window that the framer completes sends exactly one list, after its last
sample is written. The list holds one record per instant in increasing
position, and the last record has ``last`` set. It holds at most
``REFILL_MAX`` (64) instants, the earliest ones, and sets ``overflow`` when
more fell in the window. For example, a burst that blanks ADC samples 10 to 29
on branch 0 and 12 to 31 on branch 1 gives 22 records: two with mask 01, 18
with mask 11 and two with mask 10. A window without instants sends one record
with ``instant`` clear and ``last`` set. A window dropped as
an overrun or aborted by a gap or a restart sends nothing, so the refill must
match lists to symbols by ``count``.

With ``blank_ready`` high the list leaves within 80 cycles of the window end,
long before the window's first transform is done, so the list is always
complete before the symbol's first cell leaves postsync. The list of a window
is recorded while the window is collected. If the previous list is still
being sent when a window starts, because ``blank_ready`` was held low, that
window cannot be recorded and its list is a single record with ``instant``
clear and ``overflow`` set, sent after the previous list. The refill
must not hold ``blank_ready`` low across two window starts (an assertion in
``scv_fft_blank`` checks it).

Notch report
------------

r2c reports every notch of every branch as ``scv_notch_rep_t`` on
``notch_rep[branch][notch]``, so chest can rebuild the response that the
notches leave on the channel. ``locked`` is the lock state that ``STATUS``
shows, and a notch that is not locked passes its input unchanged. ``freq`` is
the notch frequency at the resampled rate (2\ :sup:`24` is one resampled
sample rate, signed), and ``radius`` is the pole radius r as an unsigned
fraction of 2\ :sup:`16`. It is 65280 (r = 1 - 2\ :sup:`-8`) for every notch.

A locked notch works at the 2x rate. For a component at frequency f, in the
same units as ``freq``, it has the response

  H(f) = (1 - exp(j d)) / (1 - r exp(j d)), with d = pi (``freq`` - f) / 2\ :sup:`24`

and the three notches of a branch multiply. ``freq`` is taken before the
resampler's derotator, so the resampled stream sees the notch at ``freq`` -
``derot_freq``. The sampling-rate offset moves it by at most 200 ppm of its
value, which can be neglected. For example, in 8K carrier k sits at
f = 2048 k, and a notch on carrier 1000 (``freq`` = 2,048,000) lowers
carrier 1001 by 20 dB and carrier 1010 by 3 dB. In 2K the same notch spans a
quarter as many carriers.

Tables
------

Each mode has its own region of each per-mode table, so both modes are resident
together. Entries are one 32-bit word each. Unused upper bits are written as 0
and read as 0.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 52

   * - table
     - 2K region
     - 8K region
     - entry
   * - carrier map (2048 / 8192 entries, by carrier index)
     - 0x10000
     - 0x18000
     - [3:0] scattered pilot in symbol phase 0 to 3, [4] continual pilot, [5]
       TPS, [6] reference bit, [7] active
   * - continual-pilot list (64 / 256 entries)
     - 0x08000
     - 0x08400
     - [12:0] carrier index, [15] last entry (that entry is still used),
       entries in ascending carrier order. The list also ends at the end of
       its region
   * - symbol permutation H(q) (1512 / 6048 entries)
     - 0x20000
     - 0x28000
     - [12:0] data-cell address
   * - bit permutations (six tables of 126 entries, shared)
     - 0x09000
     - 
     - entry 126 e + u: [6:0] source position of bit e of cell u in its block

The carrier index k runs from 0 to K-1 (K = 1705 or 6817). Carrier k sits at
FFT bin (k - (K-1)/2) mod N, so the centre carrier falls at DC. A scattered
pilot sits on carrier k in symbol phase p when the map says so, which for the
documented structure is every twelfth carrier, shifted by three per phase, so
that after temporal interpolation every third carrier carries a pilot. The
scattered-pilot phase of a symbol is its count modulo 4 plus the phase found at
acquisition.

Pilot values are real: 4/3 x (1 - 2 w) for scattered and continual pilots,
where w is the reference bit. TPS cells are differentially encoded BPSK with
amplitude 1.

The symbol permutation maps data-cell address q (0 to D-1, D = 1512 or 6048) to
H(q). For an even symbol the deinterleaver outputs, at position q, the data
cell received at address H(q). For an odd symbol it outputs, at position H(q),
the data cell received at address q. Data cells are addressed in the order of
their carrier index, skipping pilot and TPS cells.

Bits are deinterleaved in blocks of 126 consecutive output cells of the symbol
deinterleaver. Bit e of output cell u of a block is bit e of the cell at
position P\ :sub:`e`\ (u) of the same block,
where P\ :sub:`e` is bit-permutation table e.

Table access and protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Table accesses need all four ``pstrb`` bits for a write, or they answer
``pslverr`` and change nothing. The datapath has priority on every table RAM.
An APB table access therefore waits for a free cycle: ``pready`` rises at most
16 cycles after the access phase starts.

A write is refused with ``pslverr`` and leaves the table unchanged when:

* a symbol of that mode is in flight, from the framer's snapshot until it has
  left the output ports or been dropped, whether or not the receiver is
  enabled;
* the receiver is enabled and the region is the configured mode's, or the
  configuration is blind (both regions);
* it targets the bit permutations while the receiver is enabled or any symbol
  is in flight.

``STATUS.TABLES_FREE`` reads 1 when the receiver is disabled and no symbol is in
flight, so every write will be accepted. Reads are always allowed.

After a disable every symbol in flight leaves or is dropped once the pipeline
has drained. While no symbol has reached the deinterleaver, as during
acquisition, ``STATUS.TABLES_FREE`` must read 1 within two symbol periods of
the write that clears ``CTRL.ENABLE``, because the last window that the framer
took ends at most a period after the disable and its drain follows within the
cycle budget of 85 % of a period. ``top-disable_int_search_2k`` checks this in
2K at guard 1/32. It disables the receiver six times during the integer search
(``STATUS[3:0]`` = 4), each time at its own share of the second search
window's way through the FFT and postsync, and after each disable it writes a
word of the 2K carrier map and reads it back. The receiver is then enabled
once more without a reset and must deliver two whole symbols, in order,
within 2 x 14 periods plus ``CFG_LOCK.LOSS``.

A table access and a datapath read in the same cycle: the datapath wins and the
access waits. Two APB accesses never overlap, because APB has one outstanding
transfer.

Symbols with a data-cell count from the map that differs from the configured
count of their mode are dropped whole at the deinterleaver and set
``IRQ_STATUS.CELL_COUNT``.

Output streams
--------------

Soft bits
~~~~~~~~~

Soft values are signed, symmetric and saturated: -7 to +7 with 4-bit soft bits
and -3 to +3 (sign-extended to 4 bits) with 3-bit soft bits. A positive value
means that 0 is the more likely bit. Each beat carries two consecutive soft
values.

.. list-table::
   :header-rows: 1

   * - signal
     - bits
     - meaning
   * - ``tdata``
     - [3:0]
     - soft value 2j of the packet
   * - ``tdata``
     - [7:4]
     - soft value 2j + 1
   * - ``tuser``
     - [15:0]
     - symbol count
   * - ``tuser``
     - [16]
     - drop flag: one or more symbols were dropped since the last delivered one
   * - ``tlast``
     - 
     - last beat of the symbol

The symbol count and the drop flag are the same on every beat of a symbol. The
bits of a symbol leave in the order of its output cells u = 0 to D-1, and
within a cell in rising bit index e. Without hierarchy every bit goes to the HP
port and the LP port is idle. With hierarchy (``ALPHA`` not 0) bits 0 and 1 of
every cell go to HP and the rest to LP, so HP carries D beats and LP D or 2D.
Only symbols whose tag says they are to be delivered appear, and each appears
whole on every enabled port or not at all. A symbol refused by its delivery
verdict (see "Delivery") is left out like one whose tag says no delivery. It
counts in no statistic and raises no interrupt. When it is refused only at its
last cell, a drop flag it had taken over passes on to the next delivered
symbol.

The deinterleaver admits a symbol to its two-symbol output buffer only when a
whole slot is free at the symbol's start. Otherwise the symbol is dropped whole,
``IRQ_STATUS.OUTBUF_DROP`` is set and the next delivered symbol carries the drop
flag. A slot is released when every enabled port has taken its last beat.
``tvalid``, ``tdata``, ``tuser`` and ``tlast`` hold while ``tready`` is low.

Constellations and soft values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits y0, y2, y4 select the real coordinate and y1, y3, y5 the imaginary one.
The sign bit (y0 or y1) is 0 for a positive coordinate. The magnitude on each
axis, with alpha = 1 for non-hierarchical modulation, is:

.. list-table::
   :header-rows: 1

   * - constellation
     - magnitude bits
     - magnitude
   * - QPSK
     - none
     - 1
   * - 16-QAM
     - y2 (y3)
     - 1: alpha, 0: alpha + 2
   * - 64-QAM
     - y2 y4 (y3 y5)
     - 10: alpha, 11: alpha + 2, 01: alpha + 4, 00: alpha + 6

Points are scaled by the usual normalization factors (1/sqrt(2), 1/sqrt(10),
1/sqrt(20), 1/sqrt(52), 1/sqrt(42), 1/sqrt(60), 1/sqrt(108)) so that every
constellation has unit mean power. In the soft-bit stream bit e of a cell is
y\ :sub:`e`.

For a coordinate u in unnormalized units (grid spacing 2) the bit metrics
before CSI weighting are: sign bit, u; 16-QAM magnitude bit, abs(u) - (alpha +
1); 64-QAM first magnitude bit, abs(u) - (alpha + 3); 64-QAM second magnitude
bit, abs(abs(u) - (alpha + 3)) - 2. A soft value is the metric times CSI/64,
times 2 for 4-bit or 1 for 3-bit soft bits, rounded half away from zero and
saturated.

A top-level test compares soft values with the reference model on the same
samples. At least 99 % of them must be within 1 of the model's value, and at
least 99.5 % of those whose model value is 2 or more in magnitude must have the
same sign. The uncoded bit error rate, taken from the signs with a soft value of
0 counted as half an error, must not exceed 1.3 times the model's plus 2e-4. The
first symbol after an acquisition is left out of the value comparison, because
its CSI uses a running mean.

Monitor stream
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - bits
     - meaning
   * - ``tdata``
     - [11:0]
     - real part of the equalized cell, signed, 2\ :sup:`-9` units
   * - ``tdata``
     - [23:12]
     - imaginary part
   * - ``tdata``
     - [31:24]
     - CSI, unsigned, 64 is the mean of the previous symbol
   * - ``tuser``
     - [15:0]
     - symbol count
   * - ``tuser``
     - [28:16]
     - carrier index
   * - ``tuser``
     - [29]
     - gap: one or more cells were dropped before this one
   * - ``tuser``
     - [31:30]
     - cell kind: 0 data, 1 scattered pilot, 2 continual pilot, 3 TPS
   * - ``tlast``
     - 
     - last active carrier of the symbol

A continual pilot that is also a scattered pilot in the symbol's phase has
kind 1. The monitor carries every active cell of every symbol that reaches the
equalizer, in carrier order, at unit mean power for data cells. It has a
16-entry FIFO. A cell that finds the FIFO full is dropped and counted, sets
``IRQ_STATUS.MON_DROP``, and the next beat that leaves carries the gap flag. A
beat once presented holds until taken, and the monitor never stalls the
datapath.

CSI is sum\ :sub:`b` abs(H\ :sub:`b`)\ :sup:`2` / s\ :sub:`b` for the cell's
carrier, where H is the channel estimate and s the tracked noise power of
branch b (see noise tracking below), scaled so that the mean over the previous
symbol's data cells reads 64, and saturated at 255. The first symbol after a
reset, the symbol with the restart flag and the symbol after it are scaled by
their own running mean over the data cells up to the cell, because the restart
symbol's estimate comes from an incomplete pilot grid. A top-level test requires at least 95 % of the data cells' CSI
values to be within 8 or 15 % of the model's, whichever is larger.

Equalized cells are x = sum\ :sub:`b` conj(H\ :sub:`b`) Y\ :sub:`b` /
s\ :sub:`b` divided by sum\ :sub:`b` abs(H\ :sub:`b`)\ :sup:`2` /
s\ :sub:`b`, with s\ :sub:`b` the noise of branch b on the cell's carrier as
the weights of noise tracking give it, so a branch whose noise is higher as a
whole weighs less on every carrier. A top-level test compares them with the reference model as an
error vector: the MER of the RTL cells, measured against the model's cells,
must exceed the model's own MER by 10 dB or more, and the RTL's MER must be
within 0.3 dB of the model's. The model's cells are computed for the block's
FFT window positions and pilot history, which the test finds from the data.

Noise tracking
~~~~~~~~~~~~~~

The equalizer keeps a noise state N\ :sub:`b`\ (k) for every carrier k of
each branch, the log2 of the residual power in 1/128 steps (unsigned, 0 to
4095, so 0 dB to 96 dB above one cell LSB squared), and a count m(k) of the
measurements that the carrier's states hold (1 to 31). Both states and the
count of a carrier sit in one 29-bit word of a single-port RAM of 6817 words
(``scv_ram_sp``, four ``fakeram7_2048x39`` macros at ASAP7). The word is read
when the cell enters and written back when its residual is known, and only the
relative values of the states matter, because CSI is normalized per symbol.

Data and TPS cells are measured on every branch against one point d, the
decision of a single branch c. Pilot cells are not measured, because the
channel estimate at a pilot is built from that pilot. They keep their state,
and in a symbol that starts afresh they take the level last measured on the
same branch (the data or TPS carrier just below them, or 0 after a reset).

The deciding branch is chosen on every cell from the residual of each branch
against its own decision. Let l'\ :sub:`b` be the level of branch b measured
against d\ :sub:`b`, its own decision (computed as l below), and p and f those
of P\ :sub:`b` = abs(H\ :sub:`b`)\ :sup:`2` as for levels below. The score of
branch b is l'\ :sub:`b` - (128 p + T(f)), and c is branch 1 when its score is
the lower one, otherwise branch 0. A branch with
P\ :sub:`b` = 0 is taken only when the other has P = 0 as well, and a branch
whose level offset o\ :sub:`b` (see below) exceeds 512 only when the other has
P = 0. When both decisions agree, c does not change the measured levels. In a
symbol that starts afresh every branch is measured against its own decision
(c = b).

The score is the log of the own residual over the channel power, that is, how
far the branch's equalized cell lies from its own point. The branch to keep
from deciding is one hit by a strong interferer. If it decided, the clean
branch would be measured against a wrong point and its state would rise, while
the hit branch's state stayed low. A cell moved at random by a strong tone lies
anywhere within half a grid step of its own point, as does a cell in a deep
fade, while a clean cell lies within its noise. For example, a 64-QAM cell
moved by a tone lies on average 1/6 of a grid step squared from its point,
12 dB more than the noise of a branch at 30 dB. With the hit branch kept out,
it is measured against the clean decision from the first symbol after a fresh
start, and its state rises to the full interference. The branch levels are
left out of the score because they are measured against the picks, and taking
them in would feed the picks of one symbol into those of the next.

The decision of branch c is the constellation point nearest to
conj(H\ :sub:`c`) Y\ :sub:`c` / P\ :sub:`c` on each axis (levels alpha + 2j of
the symbol's constellation with alpha as the demapper uses it), and +-1 by the
sign of Re conj(H\ :sub:`c`) Y\ :sub:`c` for TPS cells. In integers, with z one
axis of conj(H\ :sub:`c`) Y\ :sub:`c` and K below, the level is alpha + 2r,
where r counts the j below the top ring for which abs(z) K >= 256 (alpha + 1 +
2j) P\ :sub:`c`, and it takes the sign of z (positive for z = 0). With the grid
scale k (the square root of the constellation's mean power, 1 for TPS) and
K = round(256 k), the residual per axis is
e = floor((Y K + 128) / 256) - (H a), where a is d on the unnormalized grid, and
the measured level is l = 128 p + T(f) - round(128 log2 k\ :sup:`2`). Here p is
the position of the leading one of P = e\ :sub:`re`\ :sup:`2` +
e\ :sub:`im`\ :sup:`2`, f the seven bits below it and T(f) = round(128
log2(1 + (f + 0.5)/128)). P = 0 gives l = 0, and l is clamped to 0 to 4095.

A symbol starts the states afresh (N = l, and m = 1 on every carrier, pilots
included, whose borrowed level counts as their first measurement) when its own tag or the tag of the symbol before it has the
restart flag, after a reset, and after a symbol that started afresh was cut
short. The symbol with the restart flag is the first stored symbol of a fill,
which leaves chest before an impulse response from a complete pilot grid
exists. Its residuals can lie well above the noise, so the states it leaves
are discarded and the next symbol starts them again. Its means give only the
offsets of the next symbol's first cells. Note that the first cell of a symbol
is taken only after every state of the previous symbol has been written, about
22 cycles.

In every later symbol a measured cell moves each state by
N = N + floor((l - N + 2\ :sup:`s-1`) / 2\ :sup:`s`) (s = 0 takes l) and then
counts m up by one, up to 31. A pilot cell keeps its states and its count.
Here s is the bit length of m before the cell, at most S =
``CFG_CHEST.NOISE_SHIFT``, and s is S once m has reached 31 (which matters
only for S above 5). The states
therefore average almost plainly over their first measurements (the second
takes the mean of two, the third and fourth move by a quarter) and then by
2\ :sup:`-S`. The count is kept per carrier because a scattered pilot skips
the measurement of its carrier in one symbol of four, so the states of
different carriers in one symbol can hold different numbers of measurements.

Each branch keeps a mean level M\ :sub:`b` in 1/8192 of a state unit over
the measured cells of every symbol. The first measured cell of each symbol sets
M = 8192 l and a count n = 1. Every later measured cell of the symbol moves the
mean by M = M + floor((8192 l - M) / 2\ :sup:`k`), where k is the bit length
of n before the cell, at most 13, and n then counts up to 8191. The mean is
therefore close to a plain average over the whole symbol. We restart it with
every symbol because a mean carried across the boundary leans on the last few
hundred carriers. In a frequency-selective channel their level differs from the
symbol's, and the offsets taken from it would move the CSI scale of the whole
next symbol.

Each branch also keeps a state level K\ :sub:`b`, the mean of the new states
of the measured cells, restarted and stepped like M\ :sub:`b` (with
8192 N in place of 8192 l). The states follow a change of the noise only by their
share per symbol, and so does K\ :sub:`b`, so a branch whose noise has just
fallen does not look risen on every carrier.

The weights follow each branch's noise level, and each carrier's own state
where it stands apart from the other branch's by more than its measurements
scatter. When a symbol's first cell enters, the means cover the whole symbol
before it, and the branch levels L\ :sub:`b` = floor(M\ :sub:`b` / 8192) are
held for the symbol, with L the lower of them, and each branch's offset is
o\ :sub:`b` = max(L\ :sub:`b` - L - 32, 0). The 32 (0.75 dB) keeps the
scatter of the means between symbols out of the CSI scale, and costs the
combining at most 0.03 dB. The state levels are held with them. On a carrier,
with K'\ :sub:`b` = floor(K\ :sub:`b` / 8192), the rise of branch b is
u\ :sub:`b` = max(N\ :sub:`b` - K'\ :sub:`b`, 0), how far its state stands
above its own state level, q\ :sub:`b` = u\ :sub:`b` - u\ :sub:`c` is its rise
over the other branch c, and v\ :sub:`b` = (N\ :sub:`b` - K'\ :sub:`b`) -
(N\ :sub:`c` - K'\ :sub:`c`) is the same difference without the floor of 0 on
either rise. The excess of branch b is

    r\ :sub:`b` = min(max(N\ :sub:`b` - L - 512, o\ :sub:`b` + e\ :sub:`b`),
    4095),

    e\ :sub:`b` = max(q\ :sub:`b` - D, v\ :sub:`b` - 2 D, 0),

where D = D(m) is the dead zone for the carrier's count m (the count read with
the states, before the cell counts up). Every cell, pilots included, is
weighed by its own carrier's states and count. The term v\ :sub:`b` - 2 D is
left out while m is below 4, and while the offsets lie 256 or more apart
(abs(o\ :sub:`b` - o\ :sub:`c`) >= 256). D(1) is 512, and each further
measurement moves it as it moved the states, toward D\ :sub:`inf` = 128 + floor(384 / 2\ :sup:`S`):
D(m + 1) = D(m) + floor((D\ :sub:`inf` - D(m) + 2\ :sup:`s-1`) /
2\ :sup:`s`), with s the step that a cell counted m takes (D(m + 1) =
D\ :sub:`inf` when s is 0), and D(31) = D\ :sub:`inf`. At S = 3 the counts 1
to 8 give 512, 344, 302, 271, 259, 249, 240 and 232, D(30) is 180 and D(31)
is 176.

Its weight is w\ :sub:`b` = G(r\ :sub:`b` mod 128) / 256 /
2\ :sup:`floor(r_b / 128)`, with G(f) = round(256 x 2\ :sup:`-f/128`). Each
weighted term is floor(v G / 2\ :sup:`8 + floor(r_b / 128)`) for v the real and
imaginary parts of conj(H\ :sub:`b`) Y\ :sub:`b` and for
abs(H\ :sub:`b`)\ :sup:`2`, and the sums over the branches give x and the CSI
power.

In plain noise the rises scatter around 0, so e\ :sub:`b` is 0 on nearly every
carrier, the branch with the lower level weighs 1 and the other weighs
2\ :sup:`-o_b/128`. For example, when branch 1 receives the signal 16 dB below
branch 0 with noise of the same power, the AGC raises branch 1 until its noise
lies about 16 dB (680) above branch 0's, so o\ :sub:`1` is about 648 and branch
1 weighs about 2\ :sup:`-5.1`. The terms then act as follows:

* The first term weighs down a state more than 12 dB above the lower level. A
  single measurement in plain noise exceeds that only when it is 9 times the
  mean power, in about one cell of 8,000, because the mean of the logs lies
  0.83 (in log2) below the log of the mean power. When an interferer raises the
  states of both branches, this term lowers the carrier's CSI.
* q\ :sub:`b` - D follows a branch's rise over the other branch beyond the dead
  zone, which keeps the scatter of the states out of the weights. In plain
  noise at S = 3 the rise of one branch over the other passes D(m) on about
  one carrier in a thousand for counts of 2 to 4, and on fewer as the states
  average further (about one in 10,000 from 12 measurements on). A single
  measurement needs a rise of 512 (12 dB), and an average of 31 one of 176.
  A rise inside the dead zone is not followed at all, so the scatter of the
  states weighs a clean carrier down only on those few carriers, and there
  only by the small part of the rise beyond D.
* v\ :sub:`b` - 2 D also sees a state of the other branch that lies below its
  own level. The rises are taken no lower than 0 because the log of a single
  measurement scatters far further below its mean than above it (one
  measurement in 30 lies 4 log2 units below). From four measurements on the
  states have averaged enough for the whole difference to be used beyond twice
  the dead zone. Together the two terms are passed on about 2.6 carriers in a
  thousand of plain noise at a count of 4, one in a thousand at 6 and fewer
  after. It matters on a carrier whose noise lies well below its branch's
  level on both branches, where an interferer on one branch lifts
  that state only to about its level. For example, with the noise of carrier
  k 8 dB (340) below both levels and a tone 9 dB above it on branch 0,
  q\ :sub:`0` is 170, inside the dead zone, while v\ :sub:`0` is 510, and with
  D = 176 branch 0 is weighed down by 158. With the other branch's level
  6 dB or more above, that branch adds little to the sum, and the term would
  mostly lower the CSI of the carrier on the scatter of its states. With one
  antenna dead, for example, the dead branch's state lies far below its level
  on a few carriers of every symbol, and the live branch would be weighed
  down there.

For example, a CW interferer 9 dB above branch 0's noise on carrier k, with
branch 1's level 2.6 dB (about 110) above branch 0's, raises the state of
branch 0 by about 510 and leaves branch 1's at its level. With a count of 1
(D = 512) branch 0 weighs 1 and branch 1 2\ :sup:`-78/128`. From a count of 2
on, branch 0 is weighed down by 510 - D, by 334 once D has settled at 176
(S = 3). A CW interferer 30 dB above the noise on carrier k of branch 0,
with both branches at one level, raises that state by about 1276, so r is
1276 - D and branch 0 weighs 2\ :sup:`-8.6` on carrier k once D has settled.

A symbol that starts afresh has no states and is weighed by the branch offsets
alone, r\ :sub:`b` = o\ :sub:`b`. Its first cells take the offsets held from
the symbol before. Once 32 of its measured cells have entered the means, each cell
takes the offsets of the means as they stand when it enters. These include
branch 0 of every measured cell of the symbol accepted 17 or more cycles before
it and branch 1 of those accepted 18 or more cycles before it, and the count of
32 is taken on branch 1. With one antenna dead, the offsets held from the
symbol before already weigh the dead branch down, so every cell is that of the
live branch.

``NOISE_SHIFT`` is read from the active configuration, so a change takes effect
within one symbol. With S above 4 the average moves in steps coarser than 0.2 dB
and stalls within 2\ :sup:`S`/128 of the level.

Blanked samples lower a symbol's CSI. With B the blank count in the symbol's
tag and N the FFT size of its mode (2048 or 8192), the cell count that divides
the mean becomes floor(n (N - 4 B) / N), or 0 when 4 B is N or more, so every
CSI value of the symbol is scaled by about 1 - 4 B / N. For example, 64 blanked
samples in a 2K symbol take CSI down by 12.5 %.

MER
~~~

MER is 10 log10 of the sum over the symbol's data cells of the power of the
nearest constellation point, divided by the sum of the power of the error to
it, in 1/16 dB. It is written to ``MER`` when the symbol's last data cell has
left the demapper. The register must read within 0.5 dB of the model.

TPS
~~~

For every TPS cell the product of the cell and the conjugate of the same carrier
in the previous symbol is summed over the branches. The real parts are summed
over the TPS carriers of the symbol and the raw bit is 1 when that sum is
negative (a phase change). One raw bit per symbol enters the TPS FIFO with
bits [7:0] of the symbol count. The FIFO holds 16 entries. When it is full the
newest bit is dropped and ``IRQ_STATUS.TPS_OVERFLOW`` is set.

The reference of symbol n is always symbol n - 1 of the same acquisition, and a
symbol yields a bit only while the receiver tracks. Exactly these symbols yield
no bit:

* every symbol framed before the first symbol of an acquisition that is framed
  for delivery (the first after enable, a gap, a loss of lock or a
  re-synchronization, which includes a committed mode change), and that first
  symbol itself, because the pilot store starts afresh with it;
* a symbol whose predecessor n - 1 was dropped at the framer (``OVERRUNS``, or
  the symbol being collected when a gap came);
* a symbol whose TPS cells reach the pilot pass after the receiver has left
  tracking.

So after a re-synchronization the first bit comes from the symbol that follows
the first one framed for delivery. A symbol dropped after the pilot pass (at a gap, by the
data-cell count check, at the output buffer or by the delivery verdict) still
yields its bit and serves as the next symbol's reference. A symbol without a bit
shows as a gap in the counts.

The symbol count runs on across acquisitions, but no windows are framed during
search, so the relation between count and transmitted symbol changes with each
acquisition. ``TPS_FIFO.START`` marks the first entry after the pilot store
started afresh, that is the first entry of each acquisition. That entry and
every later one, up to the next marked entry, belong to the same acquisition.
For example, after an ADC reset the FIFO may read counts 6, 7 and
8 (symbols framed before the gap), then 14 with ``START`` set, 15, 16 and so
on, where 13 was the first symbol framed for delivery after the gap.

Errors and their outcomes
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - collect buffer still busy at a window start
     - symbol dropped whole at the framer, ``OVERRUNS`` counts it,
       ``IRQ_STATUS.OVERRUN`` set, next delivered symbol carries the drop flag
   * - gap in the sample stream (FIFO reset)
     - symbol being collected dropped, ``GAPS`` counts, ``IRQ_STATUS.GAP``,
       return to search
   * - data-cell count mismatch
     - symbol dropped whole at the deinterleaver, ``CELL_ERRORS`` counts,
       ``IRQ_STATUS.CELL_COUNT``, drop flag on the next delivered symbol
   * - output buffer full at a symbol start
     - symbol dropped whole, ``OUTBUF_DROPS`` counts, ``IRQ_STATUS.OUTBUF_DROP``,
       drop flag on the next delivered symbol
   * - monitor FIFO full
     - cell dropped, ``MON_DROPS`` counts, ``IRQ_STATUS.MON_DROP``, gap flag on
       the next monitor beat
   * - TPS FIFO full
     - newest bit dropped, ``IRQ_STATUS.TPS_OVERFLOW``
   * - unmapped address, write to a read-only register
     - ``pslverr``, nothing changes, reads return 0
   * - protected table write, table write without all strobes
     - ``pslverr``, table unchanged
   * - table access while the datapath reads the table
     - ``pready`` delayed, at most 16 cycles after the access phase starts
   * - no samples for ``STARVE`` x 64 cycles
     - return to search, and ``IRQ_STATUS.LOSS`` when a lock ends
   * - symbol refused by its delivery verdict (see "Delivery")
     - symbol not delivered, a gap in the symbol counts without the drop flag
   * - ``CFG_LOCK.LOSS`` bad symbols in a row, or no postsync result for two
       symbol periods
     - loss, ``IRQ_STATUS.LOSS``, return to search
   * - locked in tracking without a delivered symbol for the bound of
       "Acquisition timeline"
     - loss, ``IRQ_STATUS.LOSS``, return to search

Interrupts
----------

``irq`` is high while (``IRQ_STATUS`` and ``IRQ_ENABLE``) is not zero. Event
bits are set by the event and cleared by writing 1. A write of 1 in the same
cycle as a new event leaves the bit set. ``LOCK`` is set on each transition to
lock. ``LOSS`` is set whenever a lock ends, also by ``RESYNC``, a disable or a
committed re-synchronizing change.

Test channels
-------------

The mobile test of use case 1 runs 64-QAM in 8K at guard 1/4 on both
branches, with 28 dB SNR per branch, a clock offset of 12 ppm and two paths of
equal mean power 1638.4 samples apart (80 % of the guard). Every path of every
branch fades on its own. Its gain is a sum of 16 complex sinusoids of equal
power, each with a random phase and a Doppler shift of 40 Hz times the cosine
of a random arrival angle (the Jakes model), which gives a Rayleigh amplitude
with a maximum Doppler frequency of 40 Hz. The receiver starts cold, and the
test passes when all of these hold:

* at least 95 % of the transmitted symbols after the first delivered one
  leave on the HP port, and at least 12 of them in CI (30 in the long run);
* every delivered symbol's FFT window starts inside the span free of
  intersymbol interference for both paths, which is (G - D)/2 = 204.8
  samples to either side of its centre for a guard G and a path span D;
* the equalized-cell MER over the delivered symbols is within 0.3 dB of the
  model's on the same samples;
* the first stored symbol of every fill is not delivered.

The checker prints every symbol after the first delivered one that did not
leave, with its reason (never reached the equalizer, window outside the span,
first symbol out of the data delay, dropped at the output buffer, or refused
by its delivery verdict).

The model's cells are computed for the block's window positions, which the
checker finds from the monitor cells, and for the pilot history that restarts
with the first symbol of each fill. Everything else comes from the model's
own algorithm in floating point. It interpolates with the taps of
``fi_tables.py`` and forms the averaged profile, the two placements, the
centre and the set by the rules of "Window placement" and "Frequency
interpolation". The one stand-in is the plateau middle, for which the model
takes the true middle of the paths present in the symbol, where the middle of
an unbiased plateau lies, and compares it with the span centre of each
placement rather than with the power-weighted centre. A window placed on the wrong side of the grid
ambiguity or a wrong set therefore shows as a window outside the span or as a
MER difference.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - case
     - channel
     - judged, besides the bit and cell checks
   * - ``mobile_8k_g4``, ``mobile_8k_g4_seed2``
     - use case 1 as above, seeds 1 and 2
     - delivered share, windows, first fill symbol
   * - ``two_paths_8k_g4_seed1`` to ``_seed4``
     - 8K, guard 1/4, 16-QAM, two static 0 dB paths 1638.4 samples apart,
       cold start
     - windows on the first path, first fill symbol
   * - ``echo_fade_2k_g4``
     - 2K, guard 1/4, 0 dB echo at 409.6 samples that fades out over
       symbols 11 to 16 and returns, ``FI_AUTO`` set
     - set widens again, MER after the return, first fill symbol
   * - ``path_move_8k_g4``
     - 8K, guard 1/4, paths at 0 and 1500 samples (-3 dB), the first fading
       out from symbol 10, ``FI_AUTO`` set
     - first fill symbol
   * - ``preecho_8k_g4``
     - 8K, guard 1/4, a -10 dB pre-echo 200 samples ahead of the main path
     - windows, first fill symbol
   * - ``echo_long_2k_g32``
     - 2K, guard 1/32, an echo at 96 samples (-6 dB), longer than the guard
     - window on the strongest guard span, first fill symbol

The per-carrier noise test puts a CW carrier 10 dB below the signal on
branch 0 only, half-way between two carriers, with the notches off (2K, guard
1/32, 16-QAM, 20 dB). From the fifth delivered symbol on, the data cells within
two carriers of the CW must have a mean CSI below 0.6 times the mean of every
data cell, and 95 % of them must be within max(8, 15 %) of the model's. Their
MER must be within 1 dB of the model's on the same cells, because a few dozen
cells cannot resolve the 0.3 dB of a whole symbol. The uncoded BER must not
exceed twice the model's figure without the CW plus 2e-4.

Bit-error bounds
~~~~~~~~~~~~~~~~

A bound of the requirements (twice the clean figure) is checked as a count of
hard-decision errors, in which a soft value of 0 counts as half an error. The
clean figure is the error rate of the floating-point model on the same mode,
guard, constellation, SNR and input path without the impairment, measured over
enough bits to count at least 100 errors. For a run that measured n bits, the
bound predicts a mean of 2 x clean x n errors, and it holds when the measured
count does not exceed the 99th percentile of a Poisson count with that mean.
No fixed floor is added. A test must measure enough bits that the bound
predicts at least five errors. A figure reported against a bound comes from a
longer run of the same case in which the bound predicts at least 25 errors,
because at five the 99th percentile (11) still passes a design at twice the
bound most of the time.

The comparison of the block with the model on the same samples is a count of
the same kind. Its mean is 1.3 times the model's own error count on the bits
that the block delivered.

For example, with a clean figure of 8e-6, a 2K 16-QAM run that delivers 60
symbols (362,880 bits) predicts 5.8 errors and passes with at most 12.

Test lengths
~~~~~~~~~~~~

Every long case has two lengths, chosen by one switch of the case definitions
(``SCV_LENGTH``, ``ci`` or ``long``). CI runs the screen, which is the same case
with every check but fewer symbols after the first delivered one, or with trials
that stop once the verdict is known. ``make -f dv/tb/Makefile long-<case>`` runs
the long version, and the figure reported against a bound comes from it. A
bad-input case is lengthened until the bound predicts five errors in CI and 25
in the long run. The requirements set no SNR for the frequency step and drift,
so those cases run at 19 dB, where the bound predicts about ten errors in the CI
length.

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 20 22

   * - case
     - SNR (dB)
     - CI symbols (trials)
     - long-run symbols
     - errors predicted at the bound in CI
   * - ``bad_impulse_2k``, ``bad_cw_2k``, ``bad_adjacent_zif_2k``,
       ``bad_clip_2k``
     - 20
     - 81
     - 349
     - 7.2
   * - ``bad_adjacent_lowif_2k``, ``impulse_lowif_2k``
     - 20
     - 82
     - 350
     - 7.3
   * - ``impulse_8k_g32``, ``cw_8k_g32``
     - 20
     - 27
     - 79
     - 9.5
   * - ``cw_branch0_2k``
     - 20
     - 70
     - 294
     - 7.3
   * - ``sync_freq_step_2k``, ``sync_freq_drift_2k``
     - 19
     - 26
     - 52
     - 10.0 and 10.6
   * - ``sync_8k_pre300_m200ppm``
     - 20
     - 38, at least 12 delivered
     - 46, at least 20 delivered
     - 13.7 (model count)
   * - ``sync_8k_200ppm``
     - 20
     - 28, at least 8 delivered
     - 40, at least 20 delivered
     - 5.9 (model count)
   * - ``mobile_8k_g4``, ``mobile_8k_g4_seed2``
     - 28
     - 30, 12 after the first delivered
     - 48, 30 after the first delivered
     - 49,670 (model count, seed 1)
   * - ``reconfig_load``
     - 20
     - 12 + 6 + 12
     - 12 + 6 + 270
     - HP below 0.1 (6.5 in the long run)
   * - ``sync_blind_2k``
     - 15
     - 17 (seeds 1 to 4, stops at the first miss)
     - 17 (all 16, at least 15 within the limit)
     - not a bound row
   * - ``sync_blind_2k_etsi``
     - 15
     - 17 (4, stops at the first miss)
     - 17 (three sets of 16, ``_set1`` to ``_set3``)
     - not a bound row
   * - ``sync_resync_int_2k``
     - 32
     - 34 (seeds 310 and 311)
     - 34 (seeds 309 to 313)
     - not a bound row
   * - ``sync_known_8k``
     - 20
     - 22
     - 30
     - not a bound row
   * - ``sync_afc_tuner_g32_2k``, ``sync_known_g32_64qam_2k``
     - 30
     - 18 (2)
     - 18 (4)
     - not a bound row

Predicted errors are twice the clean figure times the bits delivered in the last
run, or 1.3 times the model's own count on those bits for a comparison with the
model. For example, a 2K 16-QAM screen at 20 dB delivers about 75 of its 81
symbols, which predicts 7.3 errors against a clean figure of 8.0e-6. The length
of a bad-input screen is set by design for five errors, with 14 symbols for
acquisition and 1.3 times the delivered symbols needed.
