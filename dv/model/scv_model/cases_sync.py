"""Acquisition, synchronization and bad-input cases with their timing checks."""

import copy

from . import params as P
from .cases import CASES, QAM16, QAM64, QPSK, case, length, segment

SPACING_2K = 64e6 / 7 / 2048

# Symbol periods within which the first valid soft bits must leave (2K blind)
ACQ_LIMIT = 14

# Acquisition timeline of doc/interface.rst (2K, blind): step, text, the
# period by whose end the plan has it done, and the state whose entry marks it
TIMELINE = (
    ("agc", "AGC settle and correlator line fill (search)", 1),
    ("coarse", "guard, coarse timing, fraction (FFT start)", 3),
    ("integer", "integer offset and pilot phase (fill)", 5),
    ("framed", "first symbol of the fill framed (track)", 5),
    ("lock", "lock declared", None),
    ("valid", "first valid soft bits", 10),
)

# Largest window step of the placement, in samples
WINDOW_STEP = 16

# SNR of the frequency step and drift cases, for which no SNR is required
STEP_SNR_DB = 19.0

# Rows of the model checker that make up "valid soft bits"
# A gap in the counts without the drop flag is allowed, because symbols that
# a re-synchronization or the tuner settling discards were never admitted.
SOFT_ROWS = ("files", "tuner", "HP whole symbols", "HP order", "HP soft values", "HP BER", "LP idle")
CLEAN_ROWS = ("files", "tuner", "HP whole symbols", "HP order", "HP BER against clean", "LP idle")


def timed(base, checks, **run):
    """A case run through the timed flow, with the checks that judge it.

    Every timed case acquires, so each one checks that the first stored
    symbol of a fill never leaves on the soft-bit ports. A case judged on
    valid soft bits within a limit also counts its bit errors against a
    settled receiver.
    """
    out = copy.deepcopy(base)
    out["run"].update({"timed": 1}, **run)
    out["checks"] = dict(checks, first_fill=1)
    if "acq_limit" in checks and "HP BER" in checks["rows"]:
        out["checks"]["settled"] = 1
    return out


def dropouts(mode, guard, first, last, every, lead=2000, ramp=32):
    """The signal off over symbols first, first + every, ... up to last, with short ramps inside each."""
    period = 2 * P.symbol_len(P.MODE_BY_NAME[mode], P.GUARD_BY_NAME[guard])
    return [{"path": 0, "start": lead + s * period, "stop": lead + (s + 1) * period, "ramp": ramp}
            for s in range(first, last + 1, every)]


def from_model(name, checks, **run):
    return timed(CASES[name], checks, **run)


def blind_set(first_seed, continual_2k="drawn", trials=16, need=15):
    """Use case 2 on seeds from first_seed, with QPSK or 16-QAM drawn per trial."""
    return timed(
        case([segment("2k", "g16", QAM16, 17)], {"snr_db": 15.0}, config={"blind": 1}, min_symbols=1,
             lead=0, tail=0, continual_2k=continual_2k,
             draw={"guard": 1, "freq_offset": 64.0, "sco_ppm": 100.0, "delay": -2560.0}),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "trials": trials, "need": need, "first_seed": first_seed,
         "constellations": (QPSK, QAM16), "locked": 1, "acq_register": 1, "symbol_errors": 1})


def dead_antenna(first_seed, dead, trials=16, need=15, all_trials=0):
    """2K guard 1/32 QPSK at 30 dB with known mode and one antenna carrying only its own noise.

    The offset's integer part and its fraction of 0.25 to 0.75 carrier are
    drawn per seed, and the stream starts in one of 16 parts of the first
    symbol, so the first trials of a set are those of the full set.
    """
    return timed(
        case([segment("2k", "g32", QPSK, 18)], {"snr_db": 30.0}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "trials": trials, "need": need, "first_seed": first_seed,
         "arrival": float(P.symbol_len(0, 0)), "arrival_parts": 16, "fraction": (0.25, 0.75), "dead": dead,
         "all_trials": all_trials, "locked": 1, "acq_register": 1, "symbol_errors": 1})


# RATE of a faded run may exceed the dead run's largest magnitude by this.
# The dead runs of the set move RATE by at most 0.1 ppm, and a rate preload
# needs a slope of 512, about 8 ppm at 2K guard 1/32 (4 ppm as a half shot).
FADED_RATE_PPM = 1.0


def faded_against_dead(first_seed, trials, rate_ppm):
    """2K guard 1/32 QPSK at 30 dB with known mode and one antenna faded, judged against that antenna dead.

    Both antennas carry the same noise power, and the faded one receives the
    signal 16 to 25 dB weaker. Each trial runs the draw twice, as drawn and
    with the faded antenna's signal removed, on the same noise. The faded
    branch alternates and the fade is drawn in eight parts of the range,
    taken from both ends inwards, with the end parts at the ends themselves,
    so the first four trials fade each branch by 25 dB and by 16 dB. The offset and the stream start are drawn as
    for the dead-antenna sets.
    """
    return timed(
        case([segment("2k", "g32", QPSK, 14)], {"snr_db": 30.0}, min_symbols=2),
        {"rows": ("files", "tuner", "HP whole symbols", "HP order", "LP idle", "symbols delivered"),
         "trials": trials, "first_seed": first_seed, "arrival": float(P.symbol_len(0, 0)), "arrival_parts": 16,
         "fraction": (0.25, 0.75), "fade": (16.0, 25.0), "fade_parts": 8, "all_trials": 1,
         "against_dead": {"mer_db": 0.5, "rate_ppm": rate_ppm}},
        rate_log=1)


SYNC_CASES = {
    # use case 2: the signal is on air at enable, so the stream starts at a
    # random point of the first symbol; each trial ends a few symbols after
    # the limit, which leaves two or three delivered symbols to check. CI runs
    # the first four seeds and needs every one within the limit, and the long
    # run has all 16 with the 15 of the requirement.
    "sync_blind_2k": timed(
        case([segment("2k", "g16", QAM16, 17)], {"snr_db": 15.0}, config={"blind": 1}, min_symbols=1,
             lead=0, tail=0,
             draw={"guard": 1, "freq_offset": 64.0, "sco_ppm": 100.0, "delay": -2560.0}),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "trials": length(4, 16), "need": length(4, 15), "locked": 1,
         "acq_register": 1, "symbol_errors": 1}),

    # use case 2 with the shadow configuration at 8K, guard 1/32, so that no
    # register holds the received mode. Its trials are the draws of the long
    # run above, which leaves the mode at 2K.
    "sync_blind_2k_cfg8k": timed(
        case([segment("2k", "g16", QAM16, 17)], {"snr_db": 15.0}, config={"blind": 1, "mode": 1, "guard": 0},
             min_symbols=1, lead=0, tail=0,
             draw={"guard": 1, "freq_offset": 64.0, "sco_ppm": 100.0, "delay": -2560.0}),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "trials": 16, "need": 15, "locked": 1, "acq_register": 1,
         "symbol_errors": 1}),

    # use case 2 on a second set of seeds, with QPSK or 16-QAM drawn per trial
    "sync_blind_2k_set2": blind_set(17),

    # use case 2 on a third set, drawn as the second
    "sync_blind_2k_set3": blind_set(33),

    # a fourth set, drawn as the second, kept out of every tuning run
    "sync_blind_2k_set4": blind_set(49),

    # use case 2 with the standard's 2K continual pilots, whose half-band
    # centroids lie 0.373 N apart against about 0.455 N on the drawn lists
    "sync_blind_2k_etsi_set1": blind_set(101, "standard"),
    "sync_blind_2k_etsi_set2": blind_set(117, "standard"),
    "sync_blind_2k_etsi_set3": blind_set(133, "standard"),

    # CI screen of the sets above: the first four seeds of set 1, every one
    # within the limit, stopping at the first miss
    "sync_blind_2k_etsi": blind_set(101, "standard", trials=4, need=4),

    # CFG_LOCK with LOCK 1 and LOSS 1 at a non-zero integer offset, so the
    # confirming window is used. Guard-peak misses of the acquisition steps
    # must not end the lock, so LOSS stays clear and delivery never breaks.
    "sync_lock1_loss1_g16_2k": timed(
        case([segment("2k", "g16", QPSK, 24)], {"snr_db": 30.0, "freq_offset": 23.4},
             config={"lock": 1, "loss": 1}, min_symbols=8),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "no_loss": 1, "no_slip": 1, "locked": 1}),
    "sync_lock1_loss1_g8_2k": timed(
        case([segment("2k", "g8", QPSK, 24)], {"snr_db": 30.0, "freq_offset": -41.7},
             config={"lock": 1, "loss": 1}, min_symbols=8),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "no_loss": 1, "no_slip": 1, "locked": 1}),

    # known mode at guard 1/32, held to the blind limit of 14 periods in every
    # trial. The signal is on air at enable, and each trial starts the stream
    # at its own point of the first symbol. The tuner takes each AFC word 521
    # samples after it changes, inside TUNER_SETTLE (13 x 1024 cycles, 579
    # samples). The screens run the first two trials of each case, the long
    # runs all four.
    "sync_afc_tuner_g32_2k": timed(
        case([segment("2k", "g32", QAM16, 18)], {"snr_db": 30.0, "freq_offset": 3.35},
             config={"afc_tuner": 1, "tuner_settle": 13}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "trials": length(2, 4), "arrival": 2560.0, "locked": 1,
         "symbol_errors": 1, "acq_register": 1},
        afc_settle=521),
    "sync_known_g32_64qam_2k": timed(
        case([segment("2k", "g32", QAM64, 18)], {"snr_db": 30.0, "freq_offset": -4.61, "sco_ppm": -5.0},
             min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "trials": length(2, 4), "arrival": 2560.0, "locked": 1,
         "acq_register": 1}),

    # integer offset at the edge of the widened search and half a carrier past
    # it, which only the retry can find; the limit is the relock bound
    "sync_int_p128_2k": timed(
        case([segment("2k", "g8", QAM16, 30)], {"freq_offset": 128.0, "sco_ppm": 20.0}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "locked": 1, "acq_register": 1}),
    "sync_int_m128_2k": timed(
        case([segment("2k", "g8", QAM16, 30)], {"freq_offset": -128.0, "sco_ppm": -20.0}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "locked": 1, "acq_register": 1}),
    "sync_int_edge_2k": timed(
        case([segment("2k", "g8", QAM16, 30)], {"freq_offset": 128.5, "sco_ppm": 20.0}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "locked": 1, "acq_register": 1}),

    # 129 carriers after the fractional part lies outside the first integer
    # search (+-128), so the first attempt fails and the widened search of the
    # retry finds it. The retry state lasts 16 cycles, too short for the polled
    # trace, so ACQ[15:8] must count the one failed attempt.
    "sync_retry_p129_2k": timed(
        case([segment("2k", "g8", QAM16, 30)], {"freq_offset": 129.3, "sco_ppm": 20.0}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "int_offset": 129, "attempts": 1, "locked": 1,
         "acq_register": 1}),

    # 8K timing range: tracking at the resampler limit, and review R6. The
    # +150 ppm preload of the first retry delivers from about 20 periods, so
    # the run leaves room for 20 more symbols (8 in CI).
    "sync_8k_200ppm": timed(
        case([segment("8k", "g32", QAM16, length(28, 40))], {"freq_offset": 3.3, "sco_ppm": 200.0},
             min_symbols=length(8, 20)),
        {"rows": SOFT_ROWS, "no_slip": 1, "locked": 1}),

    # review R3 at -200 ppm: a -10 dB path 300 samples ahead of the main one,
    # so the first window, placed on the main path, starts 300 samples past the
    # first path and about 400 from the target; 8K guard 1/16 is the shortest
    # guard that holds both paths. The first search locks at the nominal rate,
    # and the steep rate preloads restart the fill twice, so the first soft bits
    # come near 24 periods and the run leaves room for 20 more symbols (12 in
    # CI).
    "sync_8k_pre300_m200ppm": timed(
        case([segment("8k", "g16", QAM16, length(38, 46))],
             {"paths": [[0.0, -10.0], [300.0, 0.0]], "freq_offset": -2.6, "sco_ppm": -200.0},
             min_symbols=length(12, 20)),
        {"rows": SOFT_ROWS, "no_slip": 1, "converge": (WINDOW_STEP, 6, 3), "locked": 1}, window_reach=640),
    # known-mode 8K acquisition at a moderate offset, judged against the
    # relock bound of 2 x 14 periods, with its timeline printed. The screen
    # ends 22 symbols after the start, so there a first valid symbol later
    # than about 20 periods fails the case although the bound is 28.
    "sync_known_8k": timed(
        case([segment("8k", "g8", QAM16, length(22, 30))], {"freq_offset": 23.4, "sco_ppm": 40.0}, min_symbols=2),
        {"rows": SOFT_ROWS, "acq_limit": 2 * ACQ_LIMIT, "locked": 1, "acq_register": 1}),
    "sync_8k_g4_117ppm": timed(
        case([segment("8k", "g4", QAM16, 16)], {"freq_offset": 64.2, "sco_ppm": 117.0}, min_symbols=2),
        {"rows": SOFT_ROWS, "locked": 1}),

    # a frequency step of 0.2 carrier and a drift of 0.5 carrier per 100,000
    # samples (about 20 symbols), both from symbol 18 while tracking. At 19 dB
    # the bound predicts about 10 errors in the 16 symbols delivered in CI, and
    # the long run keeps the SNR so that it uses the same clean figure.
    "sync_freq_step_2k": timed(
        case([segment("2k", "g4", QAM16, length(26, 52))],
             {"snr_db": STEP_SNR_DB, "lo": {"at": 18 * 5120, "step": 0.2, "spacing_hz": SPACING_2K}}),
        {"rows": CLEAN_ROWS}),
    "sync_freq_drift_2k": timed(
        case([segment("2k", "g4", QAM16, length(26, 52))],
             {"snr_db": STEP_SNR_DB, "lo": {"at": 18 * 5120, "drift": 0.5, "spacing_hz": SPACING_2K}}),
        {"rows": CLEAN_ROWS}),

    # tuner AFC: the testbench tuner retunes 20,000 samples after a new word,
    # inside TUNER_SETTLE (460 x 1024 cycles, about four symbols), which is
    # added to the acquisition limit
    "sync_afc_tuner_2k": timed(
        case([segment("2k", "g4", QAM16, 30)], {"freq_offset": 37.4, "sco_ppm": 30.0},
             config={"afc_tuner": 1, "tuner_settle": 460}, min_symbols=1),
        {"rows": SOFT_ROWS, "acq_limit": ACQ_LIMIT, "locked": 1, "symbol_errors": 1, "acq_register": 1},
        afc_settle=20000),

    # impulses in every symbol during acquisition with the blanker off; the
    # blanker-on run is bad_impulse_2k. One retry is allowed (relock bound)
    "sync_impulse_noblank_2k": timed(
        case([segment("2k", "g4", QAM16, 20)], {"impulse": {"length": 20, "level_db": 20.0, "period": 5120}},
             min_symbols=1),
        {"rows": ("files", "tuner", "HP whole symbols", "HP order", "LP idle"), "acq_limit": 2 * ACQ_LIMIT,
         "locked": 1, "acq_register": 1}),

    # A lock that delivers nothing: the window of every seventh symbol holds
    # no signal, so every symbol lies within three of an empty window and is
    # refused, while at most two symbols in a row fail the pilot test. No lock
    # may go 16 periods without a delivery, at least one must end by that
    # rule, and after the dropouts the receiver must deliver within the
    # relock bound. Both watchdog bounds are widened, because the
    # acquisition delivers late on purpose.
    "sync_quiet_lock_2k": timed(
        case([segment("2k", "g32", QPSK, 75)],
             {"snr_db": 30.0, "fades": dropouts("2k", "g32", 1, 50, 7)}, min_symbols=4),
        {"rows": SOFT_ROWS, "quiet_lock": (1, 50), "locked": 1},
        quiet_periods=24, acq_periods=90),

    # The same dropouts up to symbol 29 on other noise, with the relock
    # judged against the model. A lock may end earlier by another loss rule,
    # so the 16-period rule is not required here.
    "sync_dropout_relock_2k": timed(
        case([segment("2k", "g32", QPSK, 56)],
             {"snr_db": 30.0, "fades": dropouts("2k", "g32", 1, 29, 7)}, min_symbols=4),
        {"rows": SOFT_ROWS, "quiet_lock": (1, 29), "quiet_rule": 0, "locked": 1},
        quiet_periods=24, acq_periods=64),

    # Review N17: the impulse refill across a loss and return in another
    # guard, and across a committed change from 2K to 8K. Bursts come every
    # two periods of the later mode, so most of its windows hold one burst or
    # none, and the refill's latency at the HP port tells corrected symbols
    # from those passed through.
    "bad_impulse_loss_g4_g32": timed(
        case([segment("2k", "g4", QAM16, 16), segment("2k", "g32", QAM16, 20, gap=40000)],
             {"impulse": {"length": 20, "level_db": 20.0, "period": 4 * P.symbol_len(0, 0)}},
             config={"blind": 1, "blank_enable": 1}, min_symbols=2),
        {"rows": ("files", "tuner", "HP whole symbols", "HP order", "LP idle"), "loss": 1, "locked": 1,
         "refill_resume": 1}),
    "bad_impulse_mode_2k_8k": timed(
        case([segment("2k", "g32", QAM16, 14), segment("8k", "g32", QAM16, 22)],
             {"impulse": {"length": 20, "level_db": 20.0, "period": 4 * P.symbol_len(1, 0)}},
             config={"blank_enable": 1}, run={"commit": 1}, min_symbols=4),
        {"rows": ("files", "tuner", "HP whole symbols", "HP order", "LP idle"), "locked": 1,
         "refill_resume": 1}),

    # Use case 3: loss and return in another guard under a CW carrier, judged
    # on the loss and relock bounds
    "bad_cw_loss_g4_g32": timed(
        case([segment("2k", "g4", QAM16, 16), segment("2k", "g32", QAM16, 20, gap=40000)],
             {"cw": {"freq_hz": 1.234e6, "level_db": -6.0}},
             config={"blind": 1, "notch_enable": 1}, min_symbols=2),
        {"rows": ("files", "tuner", "HP whole symbols", "HP order", "LP idle"), "loss": 1, "locked": 1}),

    # One antenna dead during acquisition, on each branch, held to the blind
    # limit. The screen is the first four trials of the branch 1 set, at
    # most one late, and runs all four.
    "sync_dead_b1_2k_g32": dead_antenna(1, dead=1),
    "sync_dead_b0_2k_g32": dead_antenna(17, dead=0),
    "sync_dead_2k_g32": dead_antenna(1, dead=1, trials=4, need=3, all_trials=1),

    # One antenna 16 to 25 dB down with its noise unchanged, each draw
    # against the same draw with that antenna dead. The screen runs the first
    # four draws of the set.
    "sync_faded_dead_set_2k_g32": faded_against_dead(1, trials=16, rate_ppm=FADED_RATE_PPM),
    "sync_faded_dead_2k_g32": faded_against_dead(1, trials=4, rate_ppm=FADED_RATE_PPM),

    # CTRL.RESYNC 0.4 period after the sequencer enters state 5 of the first
    # acquisition, at zero clock offset. The first window after the write has
    # no valid predecessor, so RATE must stay within the entry bound's 15 ppm
    # until the first three delivered symbols have left, and at 32 dB every
    # decision of those symbols must be right away from the ADC's 0 Hz.
    # Whether a pairing across the write moves the rate depends on where the
    # two acquisitions place their windows, so the trials draw the offset and
    # the stream start. Every seed here draws a non-zero integer offset,
    # because at 0 the testbench's 64-cycle poll never sees state 5. On a
    # block that pairs across the write, seed 310 moves RATE by about 45 ppm
    # and seed 313 takes the integer offset from the pair and delivers
    # symbols with hundreds of zero soft values. The screen runs seeds 310
    # and 311, the long run seeds 309 to 313.
    "sync_resync_int_2k": timed(
        case([segment("2k", "g32", QAM64, 34)], {"snr_db": 32.0}, min_symbols=3),
        {"rows": SOFT_ROWS, "resync": {"symbols": 3, "rate_ppm": 15.0}, "trials": length(2, 5), "first_seed": length(310, 309),
         "arrival": float(P.symbol_len(0, 0)), "arrival_parts": 4, "fraction": (0.25, 0.75), "all_trials": 1,
         "locked": 1, "acq_register": 1, "symbol_errors": 1},
        resync_state=5, resync_delay_pct=40, rate_log=1),

    # ADC domain held in reset past the starvation timeout in mid-traffic
    "sync_adc_held_2k": timed(
        case([segment("2k", "g4", QAM16, 32)], min_symbols=4),
        {"rows": ("files", "tuner", "HP whole symbols", "HP order", "HP soft values", "HP BER", "LP idle"),
         "adc_held": 1, "locked": 1, "acq_register": 1},
        reset_adc_at=14 * 5120 + 2333, reset_len=4000),

    # use case 3, bad input: BER within twice the clean figure of the same seed
    "bad_impulse_2k": from_model("impulse_2k", {"rows": SOFT_ROWS + ("HP BER against clean", "CSI"),
                                                "acq_limit": 2 * ACQ_LIMIT}),
    "bad_cw_2k": from_model("cw_2k", {"rows": SOFT_ROWS + ("HP BER against clean",), "notch": 1}),
    "bad_adjacent_zif_2k": from_model("adjacent_2k_zif", {"rows": SOFT_ROWS + ("HP BER against clean",)}),
    "bad_adjacent_lowif_2k": from_model("adjacent_2k_lowif",
                                        {"rows": SOFT_ROWS + ("HP BER against clean",)}),
    "bad_clip_2k": from_model("clip_2k", {"rows": SOFT_ROWS + ("HP BER against clean",), "clip": 1}),
    "bad_iq_2k": timed(
        case([segment("2k", "g4", QAM16, 20)], {"iq": [[1.0, 5.0], [0.8, 4.0]], "freq_offset": 0.0}, config={"iq_enable": 1}),
        {"rows": CLEAN_ROWS, "image": (-40.0, 60000)}),
    "bad_loss_2k_8k": from_model("loss_2k_to_8k", {"rows": ("files", "tuner", "HP whole symbols", "HP order",
                                                            "HP soft values", "HP BER", "LP idle"),
                                                   "loss": 1, "locked": 1, "acq_register": 1}),
}
