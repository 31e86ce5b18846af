"""Cases for channels, equalization, hierarchy, monitoring and reconfiguration."""

import copy

from . import params as P
from .cases import ALPHA2, ALPHA4, QAM16, QAM64, QPSK, case, length, segment
from .clean import screen
from .fi_tables import FI_SPREAD_THR

LEAD = 2000

# Use case 1 channel: every path of every branch fades on its own
MOBILE_DOPPLER_HZ = 40.0

# A lock may go 16 periods without a delivery before it ends. A first window
# on a late plateau edge is vetoed until chest has moved it, which takes
# about nine periods, so these cases keep the watchdog one poll beyond that.
LOCK_QUIET_PERIODS = 17

# The interpolator's default spread thresholds, in samples of the 8K mode for either mode
SPREAD = dict(zip(("spread_thr0", "spread_thr1", "spread_thr2"), FI_SPREAD_THR["8k"]))


def start_2x(mode, guard, symbol, lead=LEAD):
    """First sample of a symbol of the first segment on the 2x transmit grid."""
    return lead + 2 * symbol * P.symbol_len(P.MODE_BY_NAME[mode], P.GUARD_BY_NAME[guard])


def fade(path, mode, guard, first, last):
    """Path off from the start of symbol first to the end of symbol last, half-symbol ramps."""
    length = 2 * P.symbol_len(P.MODE_BY_NAME[mode], P.GUARD_BY_NAME[guard])
    return {"path": path, "start": start_2x(mode, guard, first) - length // 2,
            "stop": start_2x(mode, guard, last + 1) + length // 2, "ramp": length // 2}


def adc_sample(mode, guard, symbol, lead=LEAD):
    """ADC sample at which a symbol of the first segment arrives, without delay or clock offset."""
    return start_2x(mode, guard, symbol, lead)


# A CW carrier on branch 0 only, half-way between two carriers after the 0.23-carrier offset
CW_CARRIER_HZ = (276.5 + 0.23) * P.OFDM_RATE / 2048

# Rows that judge a bad-input case. The model blanks by the front's rule and
# notches, but rebuilds neither the blanked samples nor the notch response, so
# soft values and cells are printed but not judged. CSI is judged where the
# notch leaves it alone.
BAD_ROWS = ("files", "tuner", "HP whole symbols", "HP order", "HP BER", "HP BER against clean", "LP idle",
            "symbols delivered")
LOCK_ROWS = ("files", "tuner", "HP whole symbols", "HP order", "HP BER", "window on the first path",
             "first fill symbol refused", "symbols delivered")

IMPULSE_2K = {"length": 20, "level_db": 20.0, "period": 2 * P.symbol_len(0, 3)}
IMPULSE_8K_G32 = {"length": 20, "level_db": 20.0, "period": 2 * P.symbol_len(1, 0)}


# Disables of disable_int_search_2k, spread evenly over the processing time of a
# window, and the symbols sent for them. An acquisition with its disable and the
# wait for TABLES_FREE takes at most about eight periods, and the acquisition
# that delivers after the last disable about fourteen.
DISABLES = 6
DISABLE_SYMBOLS = 8 * DISABLES + 16


def judged(base, rows, **extra):
    out = copy.deepcopy(base)
    out["judge"] = list(rows)
    out.update(extra)
    return out


def mobile(seed):
    out = case([segment("8k", "g4", QAM64, length(30, 48))],
                {"snr_db": 28.0, "paths": [[0.0, 0.0], [1638.4, 0.0]],
                 "doppler_hz": MOBILE_DOPPLER_HZ, "sco_ppm": 12.0},
                run={"window_isi_free": 1, "after_first_pct": 95, "after_first_min": length(12, 30),
                     "first_fill_refused": 1, "quiet_periods": LOCK_QUIET_PERIODS},
                min_symbols=length(13, 31))
    out["seed"] = seed
    return out


def two_paths(seed):
    return judged(case([segment("8k", "g4", QAM16, 18)], {"paths": [[0.0, 0.0], [1638.4, 0.0]]},
                       run={"window_isi_free": 1, "first_fill_refused": 1}, min_symbols=3), LOCK_ROWS,
                   seed=seed)


CASES = {
    # use case 1 from a cold start, 30 symbols after the first delivered one
    # (12 in CI)
    "mobile_8k_g4": mobile(1),
    "mobile_8k_g4_seed2": mobile(2),
    "mobile_8k_g4_seed3": mobile(3),
    "mobile_8k_g4_seed4": mobile(4),

    # review R5 and N8: cold acquisition on two 0 dB paths 1638 samples apart
    "two_paths_8k_g4_seed1": two_paths(1),
    "two_paths_8k_g4_seed2": two_paths(2),
    "two_paths_8k_g4_seed3": two_paths(3),
    "two_paths_8k_g4_seed4": two_paths(4),

    # use case 3 beyond the 2K zero-IF set: impulses at low IF (review N10), in
    # 8K guard 1/32 with the refill's cycle use, and a CW carrier in 8K (N12)
    "impulse_lowif_2k": judged(screen(case([segment("2k", "g4", QAM16, 20)], {"impulse": IMPULSE_2K},
                                           config={"blank_enable": 1, "input_zif": 0})), BAD_ROWS + ("CSI",)),
    "impulse_8k_g32": judged(screen(case([segment("8k", "g32", QAM16, 20)], {"impulse": IMPULSE_8K_G32},
                                         config={"blank_enable": 1}, run={"cycles_limit_pct": 85},
                                         min_symbols=4)),
                             BAD_ROWS + ("registers read", "cycle use", "CSI")),
    "cw_8k_g32": judged(screen(case([segment("8k", "g32", QAM16, 20)],
                                    {"cw": {"freq_hz": 1.234e6, "level_db": -6.0}},
                                    config={"notch_enable": 1}, min_symbols=4)), BAD_ROWS),
    "two_paths_8k_g4": case([segment("8k", "g4", QAM16, 12)],
                            {"paths": [[0.0, 0.0], [1638.4, 0.0]]},
                            run={"window_isi_free": 1}, min_symbols=3),

    # per-carrier noise tracking: CW on branch 0, notches off
    "cw_branch0_2k": screen(case([segment("2k", "g32", QAM16, 22)],
                                 {"cw": {"freq_hz": CW_CARRIER_HZ, "level_db": -10.0, "branches": [0]}},
                                 run={"cw_settle": 4})),

    # echo beyond the guard: 96 samples against a 64-sample guard
    "echo_long_2k_g32": case([segment("2k", "g32", QAM16, 20)],
                             {"paths": [[0.0, 0.0], [96.0, -6.0]]},
                             run={"window_energy": 1, "first_fill_refused": 1}),

    # review R4: a 0 dB echo at 80 % of the guard vanishes for six symbols and returns
    "echo_fade_2k_g4": case([segment("2k", "g4", QAM16, 24)],
                            {"paths": [[0.0, 0.0], [409.6, 0.0]],
                             "fades": [fade(1, "2k", "g4", 11, 16)]},
                            config=dict(SPREAD, fi_auto=1),
                            run={"fade_first": 11, "fade_last": 16, "recover": 4, "first_fill_refused": 1}),

    # review S1: the first path fades and the path 1,500 samples later takes over
    "path_move_8k_g4": case([segment("8k", "g4", QAM16, 16)],
                            {"paths": [[0.0, 0.0], [1500.0, -3.0]],
                             "fades": [fade(0, "8k", "g4", 10, 40)]},
                            config=dict(SPREAD, fi_auto=1),
                            run={"first_fill_refused": 1, "quiet_periods": LOCK_QUIET_PERIODS},
                            min_symbols=4),

    # review S5: a -10 dB pre-echo 200 samples ahead of the main path
    "preecho_8k_g4": case([segment("8k", "g4", QAM16, 20)],
                          {"paths": [[0.0, -10.0], [200.0, 0.0]]},
                          run={"window_isi_free": 1, "first_fill_refused": 1}, min_symbols=3),

    # hierarchical streams with their own random backpressure
    "hier_2k_16qam_a2": case([segment("2k", "g32", QAM16, 14, alpha=ALPHA2)],
                             run={"hp_stall_pct": 50, "lp_stall_pct": 60, "mon_stall_pct": 20}),
    "hier_2k_64qam_a4": case([segment("2k", "g32", QAM64, 14, alpha=ALPHA4)], {"snr_db": 24.0},
                             run={"hp_stall_pct": 60, "lp_stall_pct": 50, "mon_stall_pct": 20}),

    # use case 5: a TPS frame of 68 symbols read in order, then the FIFO left
    # unread until it overflows, with the monitor sink stalled into drops
    "monitor_2k_g32": case([segment("2k", "g32", QPSK, 86)],
                           run={"mon_stall_pct": 90, "tps_hold_from": adc_sample("2k", "g32", 66),
                                "tps_hold_to": adc_sample("2k", "g32", 86),
                                "tps_frame": 68, "mer_every_symbol": 1, "mon_drops": 1},
                           min_symbols=40),

    # use case 4: constellation and alpha change, then 2K to 8K at guard 1/32, with
    # both streams stalled at random and held across the mode change. The model's
    # HP rate in the 8K segment is about 1.6e-6, so only the long run (about 260
    # delivered 8K symbols) has enough HP bits for the count rule.
    "reconfig_load": case([segment("2k", "g32", QAM16, 12, alpha=ALPHA2),
                           segment("2k", "g32", QAM64, 6, alpha=ALPHA4),
                           segment("8k", "g32", QAM64, length(12, 270), alpha=ALPHA2)],
                          run={"commit": 1, "hp_stall_pct": 40, "lp_stall_pct": 50, "mon_stall_pct": 20,
                               "fec_hold_from": adc_sample("2k", "g32", 15),
                               "fec_hold_to": adc_sample("2k", "g32", 20), "cycles_8k_pct": 85},
                          min_symbols=4),

    # use case 4 corner case: the FEC side holds from the last 2K symbols until an 8K
    # symbol has been dropped at the buffer full of 2K ones, and at least four 8K symbols
    # have left the equalizer. The first six or so 8K symbols are refused by their
    # verdicts, so the 8K segment leaves room for the drop and for deliveries after it.
    "overflow_mode_2k_8k": case([segment("2k", "g32", QAM16, 18),
                                 segment("8k", "g32", QAM16, 22)],
                                run={"commit": 1, "hp_stall_pct": 30,
                                     "hold_from": adc_sample("2k", "g32", 15), "hold_new_symbols": 4},
                                min_symbols=6),

    # TPS reception goes on while the FEC side holds and whole symbols are dropped
    "tps_drop_2k": case([segment("2k", "g32", QPSK, 26)],
                        run={"hp_stall_pct": 20, "fec_hold_from": adc_sample("2k", "g32", 18),
                             "fec_hold_to": adc_sample("2k", "g32", 22), "tps_across_drops": 1}),

    # Disables during the integer search, each while the second search window is
    # still in the FFT or postsync, with a 2K table write once TABLES_FREE rises.
    # Each disable ends an acquisition of its own after a processing reset, and
    # the acquisition after the last one starts without a reset and delivers.
    "disable_int_search_2k": case([segment("2k", "g32", QPSK, DISABLE_SYMBOLS)],
                                  {"snr_db": 32.0, "freq_offset": 0.37},
                                  run={"disables": DISABLES, "disable_from_pct": 0, "disable_to_pct": 100},
                                  min_symbols=0),
}
