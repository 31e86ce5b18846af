Design review
=============

The plan was reviewed before design work by working concrete cases through it:
ordinary operation, limits with errors and mode changes, and the budgets. A
second reading of the plan added the cases S1 to S5, and cases found later in
tests and synthesis are numbered from L1. After the first measurements of every
use case at the top level the plan was read again, which gave N1 to N12, and
the first impulse refill with its study gave N13 to N19.
Several of their fixes are not in this revision yet, and the last column of
those rows says so. Each row gives the failing
case as found, its severity, the fix now in the design and what covers it.
Where the covering test does not exist yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - 8K at 30 ppm: a cubic Farrow at the OFDM rate has a gain of 0.58 at
       carrier 3000 for a fractional delay of 0.5, cycling every 3.3 symbols,
       which temporal interpolation aliases (outer carriers at 8 to 10 dB MER)
     - serious
     - channel filter delivers a 2x stream and the Farrow interpolates that,
       with the band edge at 0.21 fs and under 0.1 dB ripple
     - ``unit-resamp`` (band-edge gain swept over the fractional delay) and
       ``top-mobile_8k_g4`` (use case 1 at 12 ppm, which fails, see the
       README)
   * - R2
     - 8K window moved by 2 samples: CPE formed from raw pilots comes out about
       pi wrong and six symbols are equalized from inverted pilots
     - serious
     - the pilot pass applies the drain's timing ramp first and stores pilots
       in that frame
     - ``unit-postsync`` (pilot pass with the ramp) and the top-level tests in
       which the window moves by whole-distance steps after acquisition
       (``top-awgn_2k_g4_16qam``, ``top-reconfig_2k_8k``, both pass)
   * - R3
     - first path 300 samples off: the ramp hides each committed move from the
       CIR, so the same move is requested every symbol and the window walks
     - serious
     - chest outputs an absolute target corrected by the compensated offset,
       ctrl counts committed moves not yet measured
     - ``unit-chest`` (window target, then a 100-sample window move with
       unchanged figures, and ``tb_ctrl_window``: a window 300 samples off at
       guard 1/32 reaches the target in six steps without overshoot, because
       ctrl steps to chest's absolute target) and
       ``top-sync_8k_pre300_m200ppm`` (8K at -200 ppm starting 300 samples off
       the first path, passes with the second rate shot of the timing loop)
   * - R4
     - an echo fades, the narrow set is chosen, the CIR from
       frequency-interpolated estimates no longer sees the echo and the set
       never widens again
     - serious
     - CIR formed from the temporally interpolated grid
     - ``unit-chest`` (every CIR input is compared with the temporally
       interpolated grid) and ``top-echo_fade_2k_g4`` (the set narrows and
       widens again and MER recovers, but the test fails on its late window)
   * - R5
     - 8K guard 1/4 with paths 1638 samples apart: the CIR repeats every 2731
       samples and the window can lock on the later path
     - serious
     - presync reports both edges of the plateau and chest places the N/3
       interval by the candidate nearer the plateau middle (refined by N8)
     - ``unit-presync`` (two 0 dB paths 1,638 samples apart confirm with the
       mode known), ``unit-chest`` (``tb_ch_cir``, both two-path placements)
       and ``top-two_paths_8k_g4_seed1`` to ``seed4`` (every seed locks on the
       first search with the window on the first path, all four pass)
   * - R6
     - 8K guard 1/4 at +117 ppm: the differential continual-pilot products turn
       a full circle across the band and the integer-offset peak cancels
     - serious
     - products summed in sub-bands of at most 1024 carriers, magnitudes added
     - ``unit-postsync`` (8K, +64 carriers with a 200 ppm slip) and
       ``top-sync_8k_g4_117ppm`` (passes)
   * - R7
     - ADC reset alone with the FIFO reader at 8 and the writer at 10: several
       Gray bits change at once and the reader pops stale words
     - serious
     - FIFO reset as a whole with a two-way handshake, gap event, starvation
       timeout
     - ``unit-front`` (each side reset alone at fill 1, 6, 11 and 16, ADC held in reset, first cycle after each reset) and the top-level ``reset_core_2k`` and ``reset_adc_2k``
   * - R8
     - blind mode, signal returns in 8K while registers say 2K: FFT size and
       table regions wrong; a 2K table write accepted while a 2K symbol is in
       deint
     - serious
     - ctrl alone writes mode and guard into the framer and tag, tables follow
       the tag, write protection covers every region in flight or selectable
     - ``unit-regs`` (protection rules), ``unit-ctrl`` (loss and relock in 8K
       blind) and ``top-bad_loss_2k_8k`` (loss and relock in time, passes). Table
       writes during a mode switch are not tested at the top level
   * - R9
     - AFC mode committed while locked: front and r2c would switch in the
       middle of a window and the symbol would be delivered as valid
     - serious
     - active copy changes only on the boundary strobe, and a change to the
       sample stream makes ctrl re-synchronize
     - ``make formal`` (``scv_regs_cfg``: every active field changes only on the strobe) and ``unit-ctrl`` (resync after a commit)
   * - R10
     - 2K blind acquisition as first planned delivers at symbol 17 against 14
     - serious
     - 2K decided first, integer offset, pilot phase and rate from the same two
       symbols, one-sided interpolation at start-up, deint reads a symbol as
       soon as it is written
     - ``unit-ctrl`` (acquisition against stub units), the measured column of
       the acquisition timeline in doc/interface.rst, and
       ``top-sync_blind_2k`` (the CI screen passes; the 16 trials of
       ``make -f dv/tb/Makefile full-sync_blind_2k`` are given in the README)
   * - R11
     - low IF: the real ADC folds the +30 dB adjacent channel into the wanted
       band
     - serious for the test
     - the tuner IF filter rejects adjacent channels at low IF, and the
       testbench tuner model carries it
     - ``top-bad_adjacent_lowif_2k`` and ``top-bad_adjacent_zif_2k`` (both
       pass)
   * - R12
     - a 20-sample impulse in a 64-sample 2K guard: blanked samples add noise
       to 20 of the 64 peak terms through their lagged partners
     - minor
     - blank bit in the presync delay line, product zero when either sample is
       blanked
     - ``unit-presync`` (impulse straddling the guard correlation during a
       blind search, blanked and not blanked, and with the wide retry window)
       and ``top-sync_impulse_noblank_2k`` (passes)
   * - R13
     - a monitor beat not taken is dropped while presented, breaking
       AXI4-Stream
     - minor
     - monitor FIFO with drop at its input and a gap flag
     - ``unit-eq`` (monitor sink stalled in bursts, AXI4-Stream assertions) and
       ``top-monitor_2k_g32`` (sink stalled 90 %, gap flags, ``MON_DROPS`` and
       the interrupt)
   * - R14
     - TPS FIFO unread or a symbol dropped: bits vanish without a marker
     - minor
     - entries carry the symbol count, overflow drops the newest bit with a
       sticky flag and an interrupt
     - ``unit-ctrl`` (TPS FIFO overflow) and ``top-monitor_2k_g32`` (FIFO left
       unread for 20 symbols: oldest 16 kept, sticky flag, interrupt) and
       ``top-tps_drop_2k`` (symbols dropped at the output buffer keep their TPS
       bits). A framer overrun during TPS reception is not tested
   * - S1
     - 8K guard 1/4: the first path fades and a path 1,500 samples later takes
       over; the ramp removes the window moves, so the grid keeps a 1,500-sample
       slope and the short-spread set averages pilots in antiphase
     - serious
     - rotate the grid by the measured centre delay before frequency
       interpolation and back afterwards
     - ``unit-chest`` (window moved by 100 samples after acquisition) and
       ``top-path_move_8k_g4`` (fails: the first search locks, but chest's
       first targets follow images of the first path and nothing is
       delivered, see the README)
   * - S2
     - searching for 2K while the channel carries 8K: no window is framed, so
       no boundary strobe comes and a commit of 8K or blind never applies
     - serious
     - the framer issues a boundary strobe every 4096 cycles while no window is
       framed, and a commit that affects the search restarts it
     - ``unit-fft`` (idle strobe every 4096 cycles), ``unit-regs`` (commit timing) and ``unit-ctrl`` (resync after a commit)
   * - S3
     - firmware disables the receiver and rewrites the bit permutations while
       an admitted symbol is still being read through them
     - serious
     - writes refused to any region an in-flight symbol uses, whether or not
       the receiver is enabled, and ``STATUS.TABLES_FREE``
     - ``unit-regs`` (an 8K symbol in flight while disabled)
   * - S4
     - tuner AFC: the tuner takes about four 2K symbols to retune after an
       ``afc_word`` step and those symbols are delivered from shifted carriers
     - serious
     - ``TUNER_SETTLE``: symbols are discarded until it expires, then the
       offset is measured again and the pilot store restarts
     - ``unit-ctrl`` (tuner settling) and ``top-sync_afc_tuner_2k`` (passes,
       the first delivery after the handover follows the residual rule)
   * - S5
     - 8K guard 1/4 with a -10 dB pre-echo 200 samples early: the pre-echo wraps
       to +2,530 in the CIR interval and the window stays late (-23 dB ISI)
     - moderate
     - start the N/3 interval ahead of the plateau edge by the span beyond the
       guard and treat earlier delays as negative
     - ``unit-chest`` (-10 dB path 120 samples early moves the window target
       early) and ``top-preecho_8k_g4`` (passes)
   * - L1
     - a symbol framed before an ADC-domain gap reaches chest after the flush,
       is stored as the first symbol of a new fill and leaves interpolated
       against pilots of the new epoch (``top-reset_adc_2k``, 4 % of soft
       values off)
     - serious
     - while a restart is pending, chest skips a deliverable symbol that
       carries no restart, because ctrl starts every deliverable symbol after a
       flush with one
     - ``unit-chest`` (deliverable symbols without a restart after a flush) and
       ``unit-fd-chain`` (flush case)
   * - L2
     - synthesis: the worst path runs from the same-slot FIFO head through the
       data-delay address into 20 macros without a register
     - serious
     - every chest RAM takes its commands and write data from flops
     - ``unit-chest``. ``make synth`` was not run again after the change
   * - L3
     - 2K guard 1/32 with a -6 dB echo 96 samples late: the CIR interval
       reaches only one guard after the window start, the echo reads as a
       pre-echo 587 samples early, and the interpolator is centred between the
       two so that set 3 misses the main path (MER about 2 dB)
     - serious
     - the interval runs from N/12 before the window start to N/4 after it,
       which leaves guard 1/4 unchanged
     - ``unit-chest`` (110-sample echo at guard 1/32 measured as a late path
       with the centred estimate, window on the first path) and
       ``top-echo_long_2k_g32`` (window within one step of the first path)
   * - L4
     - a receiver locks and every symbol then passes the pilot test but is
       withheld (window veto against chest's target, entry rule), so loss
       never counts and nothing leaves for as long as the signal lasts
     - serious
     - a lock under which no symbol is delivered for 16 symbol periods ends as
       a loss and the search restarts
     - ``unit-ctrl`` (``quiet_lock``), ``top-sync_quiet_lock_2k`` (every
       seventh window without signal, watchdog bound raised for the case)
   * - L5
     - one antenna dead: the first compared pilot pair has no branch weights
       yet, the dead branch's noise at full AGC level turns the pair slope
       to 846 and ctrl preloads the rate by -12.6 ppm with no clock offset,
       so the first delivered symbols lose 1.8 dB
     - serious
     - postsync weighs each branch of the combined pilot sums by its noise,
       measured on the same pilot pair, so a faded antenna that its AGC has
       raised enters low as well
     - ``unit-postsync`` (``2k_dead``, ``2k_faded``),
       ``top-faded_against_dead_2k_g32`` and ``top-sync_faded_dead_2k_g32``
   * - L6
     - the first rate preload takes the half-band centroids as N/2 apart and
       leaves out N/(N + Ng); with the 2K continual-pilot list of ETSI EN
       300 744 (centroids 0.373 N apart) it removes 0.77 to 0.93 of the slope
       and use case 2 misses its count. The half-band centroid drift reads
       0.86 of the truth at 8K 117 ppm, where band-edge pilots weaken
     - serious
     - the drift comes from the quarter-band span over the outer quarter
       centroids, the preloads convert it with N/(N + Ng), and later preloads
       and the second rate shot take half the drift after a fine pair
     - ``unit-postsync`` (``8k_edge``), ``unit-ctrl`` (``preload_gain``),
       ``top-sync_8k_g4_117ppm`` and the standard-list use case 2 sets
   * - N1
     - use case 1: an 8-tap interpolator centred on the window start leaves
       -29 dB of bias for a path 819 samples off, and the model used its own
       25-tap kernel, so the cells could not come within 0.3 dB
     - serious
     - interpolator centred on the middle of the path span, four sets with at
       most -45 dB of bias inside their spans, one generator for the RTL
       package and the model
     - ``unit-chest-fi`` (bias of every set against NumPy: sets 0 to 2 pass,
       set 3 misses on the outer four carriers at each end of the grid, see the
       README) and ``top-mobile_8k_g4`` (fails on its cells)
   * - N2
     - 2K, 0 dB echo at 409.6 samples, 20 dB: the CIR interval anchored on a
       plateau edge 130 to 300 samples ahead of the first path reads the echo
       one grid period early
     - serious
     - interval placed from the averaged circular profile (refined by N8)
     - ``unit-chest`` (``tb_ch_cir``) and ``top-echo_fade_2k_g4`` (the set now
       follows the echo, the test still fails on its cells after the echo
       returns, see the README)
   * - N3
     - use case 1: the loops' settled flag rarely holds under fading, so few
       symbols leave; use case 2: the flag reports settled while a 70 to 90 ppm
       rate preload still converges, so symbols leave with high BER
     - serious
     - one-shot acquisition estimates measured twice, the first delivery gated
       by the symbol's own residuals, and in tracking a symbol withheld only on
       its own evidence
     - ``unit-ctrl`` (entry rule, second preload, rate shots),
       ``top-sync_blind_2k`` (CI screen passes) and ``top-mobile_8k_g4``
       (fails on its cells, see the README)
   * - N4
     - CW on one branch: weights capped at 1 under a common floor 12 dB above
       the higher branch mean ignore a 3.5 dB branch difference and turn the
       notch neighbours' soft values to 0
     - serious
     - weights follow each carrier's tracked noise over its whole range, with
       only a scatter floor below the branch mean
     - ``unit-eq-hit-csi`` and ``top-tones_branch0_2k_g32`` pass.
       ``unit-eq-cw`` (8.98 dB against 8.20 dB with plain combining, 3 dB
       gain asked), ``top-cw_branch0_2k`` and ``top-bad_cw_2k`` fail (see the
       README's known issues)
   * - N5
     - 20-sample bursts at +20 dB in every 2K symbol: blanking spreads the lost
       share of the signal over every carrier at about -23 dB on both antennas
       at once, and even ideal blanking leaves tens of times the clean BER
     - serious
     - impulse refill unit between chest and eq, with decision-directed
       reconstruction of the blanked samples and a frequency-domain correction
     - ``unit-refill`` (reconstructed samples and corrected cells bit for bit
       against the integer model, 1 to 64 instants, pass-through order, passes);
       ``top-bad_impulse_2k`` and ``top-impulse_8k_g32`` (fail, see the README)
   * - N6
     - zero IF with the signal at 0 Hz: the DC loop removes the centre
       carrier's mean, a third of a carrier from its scattered pilot, and its
       data cross decision boundaries
     - serious
     - the additive bias of that carrier is estimated per branch in eq and
       removed before chest uses its pilot
     - ``top-bad_iq_2k`` (fails). The bias estimate is not in this revision
   * - N7
     - every BER bound adds a fixed 2e-4, so twice a clean figure near 7e-6 is
       checked as 2.14e-4, about fifteen-fold looser
     - serious for the tests
     - clean figure from the model over at least 100 errors, bound checked as
       the 99th percentile of a Poisson count at twice the clean figure, no
       floor
     - every bit-error row of the checker (``dv/model/scv_model/check.py``) and
       the clean figures of ``scv_model.clean``; ``model-self`` passes
   * - N8
     - use case 1 itself: two 0 dB paths 1,638 samples apart on an N/3 = 2,731
       circle leave gaps of 1,638 and 1,093, so the interval after the largest
       gap reads the paths 1,093 apart and puts the window inside the echo's
       ISI
     - serious
     - two candidate placements after the two largest gaps, chosen by the
       middle of presync's plateau (both edges reported)
     - ``unit-chest`` (``tb_ch_cir``, both placements and the hysteresis
       between them), ``top-two_paths_8k_g4_seed1`` to ``seed4`` (all four
       pass) and ``top-mobile_8k_g4`` (every window inside the span free
       of intersymbol interference, fails on its cells)
   * - N9
     - first stored symbol of a fill: its last pilot phase arrives in the drain
       that reads it out, so its set and centre come from a CIR with images
       every N/12 about 9.5 dB down, and its only slope measurement is the
       preload's
     - serious
     - the first stored symbol of a fill is never delivered
     - ``unit-ctrl`` and the assertion ``a_first_fill_refused`` of
       ``scv_ctrl_deliver``, and the first-fill check of every acquisition and
       channel case at the top level (the two-path and acquisition cases pass
       it)
   * - N10
     - low IF: zeroing a real ADC sample removes x + x* exp(-j 2 phi), so a
       refill of x alone leaves half the blanking error
     - serious
     - the mixing phase travels with each blanked instant and the refill
       rebuilds both terms
     - ``unit-r2c`` (blank flags and phases of low-IF input), ``unit-fft`` (blank
       chain, low-IF phases exact) and ``unit-refill`` (mirror term, passes);
       ``top-impulse_lowif_2k`` (fails)
   * - N11
     - blanked instants known to half a sample sit up to a quarter sample off
       the resampled grid and leave about -8 dB of the blanking error; five
       expected errors let a design at twice the bound pass most seeds
     - serious
     - the Farrow fraction travels with each instant, a second decision pass
       unless one pass stays within 1.5 times the clean figure, and reported
       BER figures from runs predicting at least 25 errors at the bound
     - ``unit-resamp`` (instants at 0 and +-200 ppm) and ``unit-fft`` (positions
       exact to 1/64, passes). The model study of the refill shows neither one
       nor two passes within 1.5 times the clean figure, so the second pass is
       not built. ``make -f dv/tb/Makefile long-bad_impulse_2k`` was not run
   * - N12
     - a CW notched 2 kHz wide, narrower than the pilot grid: the interpolated
       estimate does not contain the notch, the neighbours equalize about 6 dB
       low and 60 degrees turned, and their CSI falls to 0
     - serious
     - r2c reports each locked notch's frequency and pole radius, and holds a
       lock (confirmed over 2048 samples, released after 4096) so that the
       response stays steady across symbols. Chest divides the notch response
       out of the pilots and multiplies it back near the notch
     - ``unit-r2c`` (notch report within 377 Hz of the CW, and in ``cw_hold``
       one lock held for 400,000 samples and one release, passes). The chest
       side is not in this revision, and ``top-bad_cw_2k`` and
       ``top-cw_8k_g32`` fail
   * - N13
     - use case 3 impulses at 2K zero IF: the blanker flags 13 to 20 of a
       burst's 20 samples, because a noise burst 20 dB above the signal has
       samples under the threshold, and every unflagged sample costs more than
       the refill regains
     - serious
     - the blanker zeroes every sample from ``BLANK_PRE`` before to
       ``BLANK_POST`` after each accepted sample above the threshold. A sample
       is accepted when one of the next 3 is also above the threshold or when
       it lies within ``BLANK_POST`` of the last accepted one, which keeps
       clean low-IF signals from starting runs (6.8 false runs per 2K symbol
       and branch without the rule, 0.08 with it, in the study of
       ``doc/interface.rst``)
     - ``unit-front`` (cases blank and blankif: every burst sample flagged at
       both input formats and the run edges exact; case quiet: false runs of
       a clean low-IF signal). With the 64-instant refill of N14,
       ``top-bad_impulse_2k`` (65.5 errors, limit 14) and
       ``top-impulse_lowif_2k`` (317 errors, limit 14) still fail against
       twice the clean figure, with N15 open
   * - N14
     - bursts at one per symbol period and random positions put two into one
       window in seven (48 instants with the run), past ``REFILL_MAX`` = 32, so
       such symbols pass uncorrected (83 times the clean figure at 32 in the
       study, 12 at 64)
     - serious
     - ``REFILL_MAX`` = 64 instants per window, one record per instant with a
       branch mask, three lanes of 22 instants with two complex multipliers
       each sharing one twiddle, cycles unchanged
     - ``unit-refill`` (two runs in a window, instants on one and on both
       branches, 64 records, 65 records and the overflow flag, every cell and
       rebuilt sample bit for bit) and ``unit-fft`` (blank records merged by
       position, a window with two runs, more than 64 instants).
       ``top-bad_impulse_2k`` still fails with the runs of N13 (see there)
   * - N15
     - with the refill, the model's own channel estimates leave 12 times the
       clean figure and clean estimates 2 times, because the blanked instants
       put -22 dB of noise on every symbol's pilots and a wide interpolator set
       passes most of it
     - serious
     - set selection reads the averaged profile against its own noise floor,
       and the study is repeated with the model running chest's algorithm
     - ``unit-chest`` (``tb_ch_cir`` noise-floor case) and
       ``top-bad_impulse_2k`` (fails). The refill study of ``doc/interface.rst``
       was not run again in this revision
   * - N16
     - a correction of (1/N) sum x(t) per ADC-rate instant adds twice the lost
       signal and leaves the blanking error with its sign flipped, and a model
       written from the same text agrees with it
     - serious
     - each ADC-rate instant weighs 1/(2N), and blanking every instant of a
       window gives back exactly H X
     - ``unit-refill`` against its integer model, which uses the half weight.
       The check against the transform of the unblanked window, independent of
       the model, is not written yet
   * - N17
     - lists of windows that never reach the refill (integer search, gap,
       overrun, chest's delay at a re-synchronization) pair with later symbols
       if matched by order, and after a re-synchronization that restarted the
       count an old list looks newer and blocks the queue
     - serious
     - lists keyed by the framer's symbol count, which only a reset restarts,
       older lists discarded, a missing list passes its symbol uncorrected,
       and the queue emptied by chest's flush at every re-synchronization
     - ``unit-refill`` (a stale and a missing list, and ``test_flush``, where
       a list emptied by the flush leaves its symbol uncorrected),
       ``top-bad_impulse_loss_g4_g32`` and ``top-bad_impulse_mode_2k_8k``
       (the refill corrects the first delivered symbols after a loss and
       return and after a change from 2K to 8K, told apart by the refill's
       latency at the HP port)
   * - N18
     - TPS cells have no known value, so taking them from the map inverts all
       of them on about half the symbols
     - low
     - TPS cells are decided by the sign of the combined cell
     - ``unit-refill`` (every corrected symbol holds TPS cells of both signs,
       about half of them against their reference bit, and the checker fails
       a run without such a symbol)
   * - N19
     - a commit of ``BLANK_PRE`` while locked takes effect in mid-window, and a
       delay line whose length follows it shifts the sample stream by a sample
       with no tag recording it
     - low
     - a delay line of a fixed 11 samples per branch with the tap chosen by
       ``BLANK_PRE``, and a change of either count re-synchronizes like the
       blanker enable
     - ``unit-front`` (case blankif changes both counts in mid-stream and
       checks the run edges before and after) and ``unit-regs`` (both counts
       through the shadow copy). No top-level case commits a change of the
       counts
