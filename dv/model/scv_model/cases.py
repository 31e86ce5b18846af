"""Named test cases."""

import copy
import os

from . import params as P
from .clean import screen

# Test length: CI runs a screen of each long case with every check kept, and
# SCV_LENGTH=long (make -f dv/tb/Makefile long-<case>) runs the length whose
# figure the README reports
LENGTH = os.environ.get("SCV_LENGTH", "ci")
if LENGTH not in ("ci", "long"):
    raise ValueError(f"SCV_LENGTH must be ci or long, not {LENGTH!r}")
LONG = LENGTH == "long"


def length(ci, long):
    """A symbol or trial count, or an SNR: the CI screen's value or the long run's."""
    return long if LONG else ci

CONFIG_DEFAULTS = {
    "blind": 0,
    "input_zif": 1,
    "afc_tuner": 0,
    "parity": 0,
    "soft4": 1,
    "iq_enable": 0,
    "blank_enable": 0,
    "blank_factor": 8,
    "blank_pre": 5,
    "blank_post": 5,
    "notch_enable": 0,
    "agc_target": 0x40,
    "agc_shift": 6,
    "data_cells_2k": 1512,
    "data_cells_8k": 6048,
    "fi_auto": 0,
    "fi_set": 3,
    "noise_shift": 3,
    "spread_thr0": 0,
    "spread_thr1": 0,
    "spread_thr2": 0,
    "afc_kp": 4,
    "afc_ki": 8,
    "tim_kp": 4,
    "tim_ki": 8,
    "tuner_settle": 0,
    "starve": 1024,
    "lock": 2,
    "loss": 4,
}

RUN_DEFAULTS = {
    "commit": 0,
    "hp_stall_pct": 0,
    "lp_stall_pct": 0,
    "mon_stall_pct": 0,
    "reset_core_at": -1,
    "reset_adc_at": -1,
    "reset_len": 0,
    "cycles_limit_pct": 0,
    "acq_limit": 0,
}

# The block's channel estimator holds a symbol until the pilots of the three
# after it are in, so every case sends this many symbols past the last counted one.
TAIL_SYMBOLS = 4


def segment(mode, guard, constel, symbols, alpha=0, gap=0, sp_start=0):
    return {"mode": P.MODE_BY_NAME[mode], "guard": P.GUARD_BY_NAME[guard], "constel": constel,
            "alpha": alpha, "symbols": symbols, "gap": gap, "sp_start": sp_start}


def case(segments, channel=None, config=None, run=None, min_symbols=None, table_seed=1, lead=2000, draw=None,
         tail=TAIL_SYMBOLS, continual_2k="drawn"):
    chan = {"snr_db": 20.0, "freq_offset": 0.23, "sco_ppm": 0.0, "delay": 0.0,
            "paths": [[0.0, 0.0]], "level_db": 0.0}
    chan.update(channel or {})
    cfg = dict(CONFIG_DEFAULTS)
    cfg.update(config or {})
    runs = dict(RUN_DEFAULTS)
    runs.update(run or {})
    if min_symbols is None:
        total = sum(s["symbols"] for s in segments)
        min_symbols = max(1, total - 14 if segments[0]["mode"] == 0 else total - 10)
    runs["min_symbols"] = min_symbols
    return {"segments": segments, "channel": chan, "config": cfg, "run": runs,
            "table_seed": table_seed, "continual_2k": continual_2k, "lead": lead, "draw": draw or {}, "tail": tail}


QPSK, QAM16, QAM64 = 0, 1, 2
ALPHA1, ALPHA2, ALPHA4 = 1, 2, 3

CASES = {
    # bring-up
    "smoke_2k_qpsk": case([segment("2k", "g4", QPSK, 12)], {"snr_db": 30.0, "freq_offset": 0.0},
                          min_symbols=1),
    "smoke_2k_lowif": case([segment("2k", "g4", QPSK, 12)], {"snr_db": 30.0, "freq_offset": 0.0},
                           config={"input_zif": 0}, min_symbols=1),
    "smoke_8k_qpsk": case([segment("8k", "g32", QPSK, 10)], {"snr_db": 30.0, "freq_offset": 0.0},
                          min_symbols=1),
    # training run of the profile-guided top-level build
    "profile_2k": case([segment("2k", "g4", QAM16, 10)]),

    # AWGN at 20 dB per branch, known mode and guard
    "awgn_2k_g4_qpsk": case([segment("2k", "g4", QPSK, 20)]),
    "awgn_2k_g4_16qam": case([segment("2k", "g4", QAM16, 20)]),
    "awgn_2k_g4_64qam": case([segment("2k", "g4", QAM64, 20)]),
    "awgn_2k_g32_64qam": case([segment("2k", "g32", QAM64, 20)], {"freq_offset": -0.31}),
    "awgn_2k_g4_16qam_soft3": case([segment("2k", "g4", QAM16, 20)], config={"soft4": 0}),
    "awgn_2k_g4_16qam_lowif": case([segment("2k", "g4", QAM16, 20)], config={"input_zif": 0}),
    # 8K acquisition takes about 12 symbol periods, which leaves 4 counted symbols to deliver
    "awgn_8k_g32_64qam": case([segment("8k", "g32", QAM64, 16)], {"freq_offset": 0.17}, min_symbols=4),
    "awgn_8k_g4_16qam": case([segment("8k", "g4", QAM16, 16)], {"freq_offset": -0.27}, min_symbols=4),
    "awgn_8k_g4_qpsk": case([segment("8k", "g4", QPSK, 16)], {"freq_offset": 0.41}, min_symbols=4),

    # hierarchy
    "hier_2k_a2": case([segment("2k", "g4", QAM64, 20, alpha=ALPHA2)]),
    "hier_2k_16qam_a4": case([segment("2k", "g8", QAM16, 20, alpha=ALPHA4)]),
    "hier_2k_a1": case([segment("2k", "g4", QAM64, 20, alpha=ALPHA1)]),
    "hier_2k_16qam_a1": case([segment("2k", "g16", QAM16, 20, alpha=ALPHA1)]),

    # flow control, resets, cycle budget
    "fec_stall_2k": case([segment("2k", "g4", QAM16, 24)],
                         run={"hp_stall_pct": 70, "mon_stall_pct": 50}, min_symbols=2),
    "reset_core_2k": case([segment("2k", "g4", QAM16, 36)],
                          run={"reset_core_at": 14 * 5120 + 1777, "reset_len": 200}, min_symbols=4),
    "reset_adc_2k": case([segment("2k", "g4", QAM16, 36)],
                         run={"reset_adc_at": 14 * 5120 + 2333, "reset_len": 64}, min_symbols=4),
    "cycles_8k_g32": case([segment("8k", "g32", QAM64, 16)], {"freq_offset": 0.11},
                          run={"cycles_limit_pct": 85}, min_symbols=4),

    # synchronization
    "offset_2k_int": case([segment("2k", "g8", QAM16, 20)], {"freq_offset": 37.4, "sco_ppm": 60.0}),
    # use case 2: guard, offsets and arrival drawn from the seed
    "blind_2k": case([segment("2k", "g16", QAM16, 24)], {"snr_db": 15.0}, config={"blind": 1},
                     run={"acq_limit": 14}, min_symbols=6,
                     draw={"guard": 1, "freq_offset": 64.0, "sco_ppm": 100.0, "delay": 2560.0}),

    # channel
    "echo_2k_g4": case([segment("2k", "g4", QAM16, 20)],
                       {"paths": [[0.0, 0.0], [17.5, -3.0], [260.0, -6.0]]}),
    "mobile_8k_g4_64qam": case([segment("8k", "g4", QAM64, 12)],
                               {"snr_db": 28.0, "paths": [[0.0, 0.0], [1638.4, 0.0]],
                                "doppler_hz": 40.0, "sco_ppm": 12.0}, min_symbols=1),

    # bad input, long enough that twice the clean figure predicts five errors
    "impulse_2k": screen(case([segment("2k", "g4", QAM16, 20)],
                              {"impulse": {"length": 20, "level_db": 20.0, "period": 5120}},
                              config={"blank_enable": 1})),
    "cw_2k": screen(case([segment("2k", "g4", QAM16, 20)], {"cw": {"freq_hz": 1.234e6, "level_db": -6.0}},
                         config={"notch_enable": 1})),
    "adjacent_2k_zif": screen(case([segment("2k", "g4", QAM16, 20)],
                                   {"adjacent": {"offset_hz": 8.0e6, "level_db": 30.0}})),
    "adjacent_2k_lowif": screen(case([segment("2k", "g4", QAM16, 20)],
                                     {"adjacent": {"offset_hz": 8.0e6, "level_db": 30.0}},
                                     config={"input_zif": 0})),
    "clip_2k": screen(case([segment("2k", "g4", QAM16, 20)], {"level_db": 47.0})),
    "reconfig_2k_8k": case([segment("2k", "g4", QAM16, 14), segment("2k", "g4", QAM64, 10, alpha=0),
                            segment("8k", "g8", QPSK, 14)],
                           run={"commit": 1, "hp_stall_pct": 40, "mon_stall_pct": 30}, min_symbols=4),
    "loss_2k_to_8k": case([segment("2k", "g4", QAM16, 16), segment("8k", "g8", QAM16, 16, gap=40000)],
                          config={"blind": 1}, min_symbols=2),
}


def get(name):
    if name not in CASES:
        raise KeyError(f"unknown case {name}; known: {', '.join(sorted(CASES))}")
    return copy.deepcopy(CASES[name])


from .cases_channel import CASES as CHANNEL_CASES  # noqa: E402
from .cases_diversity import CASES as DIVERSITY_CASES  # noqa: E402
from .cases_sync import SYNC_CASES  # noqa: E402

CASES.update(CHANNEL_CASES)
CASES.update(DIVERSITY_CASES)
CASES.update(SYNC_CASES)
