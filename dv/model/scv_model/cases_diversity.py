"""Cases for the CSI scale across a fill and for combining with one weak or dead branch."""

import numpy as np

from . import params as P
from .cases import QAM16, QPSK, case, segment
from .check_channel import CELL_MER_DB
from .fi_tables import FI_SPREAD_THR

# Rows that decide these cases. The rows that compare cells, CSI and soft
# values with the model cell by cell are printed only. A delivered symbol whose
# CSI has collapsed has too many soft values at 0 to be aligned by them, so the
# CSI cases place HP symbols by their counts and leave the whole-symbol and
# order rules to the testbench.
STREAM_ROWS = ("files", "tuner", "HP whole symbols", "HP order", "LP idle", "symbols delivered")
CSI_ROWS = ("files", "tuner", "LP idle", "CSI against the neighbours", "zero soft values")
MRC_ROWS = STREAM_ROWS + ("MER against maximal-ratio combining",)

# CFG_CHEST 0x41 (FI_AUTO, NOISE_SHIFT 4) with the 8K-sample spread thresholds
AUTO_SET = {"fi_auto": 1, "fi_set": 0, "noise_shift": 4,
            **dict(zip(("spread_thr0", "spread_thr1", "spread_thr2"), FI_SPREAD_THR["8k"]))}

# A symbol's mean data-cell CSI may differ from the mean of its neighbours' by
# the 15 % that the CSI row allows a single cell against the model. Once its
# noise states have settled, the model keeps that mean within 1 % from symbol to
# symbol in a static channel. Under Doppler the channel power itself moves from
# symbol to symbol, so a fading case divides the block's ratio by the model's
# ratio over the same symbols and allows the 15 % on that quotient.
CSI_STEP_PCT = 15

# Zero soft values per delivered symbol are predicted from the model's own
# cells and CSI, with the CSI lowered by the same 15 %, because a lower CSI
# widens the band of cells that round to 0. The count may reach the 99th
# percentile of a Poisson count with 1.3 times that prediction as its mean, the
# factor that the BER row allows against the model.
ZERO_SOFT_CSI_PCT = 100 - CSI_STEP_PCT
ZERO_SOFT_RATIO_PCT = 130

# The delivered MER may lie below that of combining with the true noise of each
# branch by the 0.3 dB allowed against the model on the same samples, plus what
# weights scattered by 1 dB per carrier cost with equal branches (0.06 dB).
WEIGHT_SCATTER_DB = 1.0
_ratio = 10 ** (WEIGHT_SCATTER_DB / 10)
SCATTER_LOSS_DB = 10 * np.log10(2 * (1 + _ratio ** 2) / (1 + _ratio) ** 2)
MRC_MARGIN_CDB = int(np.ceil(100 * (CELL_MER_DB + SCATTER_LOSS_DB)))

CSI_RUN = {"csi_step_pct": CSI_STEP_PCT, "zero_soft_csi_pct": ZERO_SOFT_CSI_PCT,
           "zero_soft_ratio_pct": ZERO_SOFT_RATIO_PCT}
FADING_CSI_RUN = {**CSI_RUN, "csi_follow_model": 1}
MRC_RUN = {"mrc_margin_cdb": MRC_MARGIN_CDB}

# The faded run and its dead-branch reference share branch 0's samples, so a
# block that combines by the branch levels makes a faded symbol 0.055 dB better
# than the dead one (branch 1 at 18.7 dB below), with a scatter of about
# 0.01 dB over 1512 cells. The 0.3 dB allowed either way is the 99 % scatter of
# one symbol's MER over its 1512 cells (2.33 x 0.11 dB), far more than the
# shared noise leaves.
REFERENCE_MARGIN_CDB = 30

# Sixteen data carriers that are never a pilot or TPS carrier in table seed 1,
# spread over the band and at least 50 carriers from the ADC's 0 Hz
TONE_CARRIERS = (50, 157, 263, 371, 478, 584, 692, 799, 905, 1012, 1120, 1226, 1333, 1441, 1547, 1654)
TONE_OFFSET = 0.36


def tone_hz(carrier, offset):
    """ADC frequency of a 2K carrier's centre with the signal offset by a fraction of a carrier."""
    return (carrier - (P.ACTIVE[0] - 1) // 2 + offset) * P.OFDM_RATE / P.FFT_SIZE[0]


def judged(out, rows):
    out["judge"] = list(rows)
    return out


CASES = {
    # a re-synchronization after the first delivered symbol, on a static echo
    "resync_csi_2k_g16": judged(case([segment("2k", "g16", QAM16, 34)],
                                     {"snr_db": 31.0, "freq_offset": 0.41, "paths": [[0.0, 0.0], [93.0, -8.4]]},
                                     config=AUTO_SET, run={**CSI_RUN, "resync_after_first": 1, "resync_delivered": 4},
                                     min_symbols=10),
                                CSI_ROWS + ("delivered after the re-synchronization",)),

    # first acquisition on two static 0 dB paths at 80 % of the guard
    "two_paths_csi_2k_g4": judged(case([segment("2k", "g4", QPSK, 20)],
                                       {"snr_db": 30.0, "freq_offset": 0.36, "paths": [[0.0, 0.0], [409.6, 0.0]]},
                                       config=AUTO_SET, run=dict(CSI_RUN), min_symbols=6),
                                  CSI_ROWS),

    # first acquisition on a -6 dB echo at 78 % of the guard, every path fading at 28.9 Hz
    "doppler_echo_csi_2k_g4": judged(case([segment("2k", "g4", QAM16, 20)],
                                          {"snr_db": 30.0, "freq_offset": 0.29, "paths": [[0.0, 0.0], [400.8, -6.0]],
                                           "doppler_hz": 28.9},
                                          config=AUTO_SET, run=dict(FADING_CSI_RUN), min_symbols=6),
                                     CSI_ROWS),

    # branch 1 in a fade: its signal 16 dB down, its noise as on branch 0
    "faded_branch_2k_g32": judged(case([segment("2k", "g32", QPSK, 20)],
                                       {"snr_db": 30.0, "freq_offset": 0.57, "branch_gain_db": [0.0, -16.0]},
                                       run=dict(MRC_RUN), min_symbols=6),
                                  MRC_ROWS),

    # branch 1 dead: only its own noise, which the AGC raises to the target
    "dead_branch_2k_g32": judged(case([segment("2k", "g32", QPSK, 20)],
                                      {"snr_db": 30.0, "freq_offset": 0.57, "branch_gain_db": [0.0, -300.0]},
                                      run={**MRC_RUN, "acq_limit": 14}, min_symbols=6),
                                 MRC_ROWS + ("registers read", "acquisition")),

    # branch 1 dead at another carrier offset: every hard decision of every delivered symbol
    "dead_decisions_2k_g32": judged(case([segment("2k", "g32", QPSK, 20)],
                                         {"snr_db": 30.0, "freq_offset": 0.33, "branch_gain_db": [0.0, -300.0]},
                                         run={"hard_decisions": 1}, min_symbols=6),
                                    STREAM_ROWS + ("hard decisions",)),

    # branch 1 19 dB down, judged symbol by symbol against a second run of the
    # same stimulus with branch 1 dead (dead_decisions_2k_g32, same seed)
    "faded_against_dead_2k_g32": judged(case([segment("2k", "g32", QPSK, 20)],
                                             {"snr_db": 30.0, "freq_offset": 0.33, "branch_gain_db": [0.0, -19.0]},
                                             run={"reference_margin_cdb": REFERENCE_MARGIN_CDB}, min_symbols=6),
                                        STREAM_ROWS + ("MER against the dead branch",)),

    # branch 1 2.6 dB down, sixteen tones on branch 0 only, each 9 dB above its noise in the carrier
    "tones_branch0_2k_g32": judged(case([segment("2k", "g32", QPSK, 26)],
                                        {"snr_db": 30.0, "freq_offset": TONE_OFFSET, "branch_gain_db": [0.0, -2.6],
                                         "tones": {"freqs_hz": [tone_hz(k, TONE_OFFSET) for k in TONE_CARRIERS],
                                                   "carriers": list(TONE_CARRIERS), "carrier_db": 9.0,
                                                   "fft_size": P.FFT_SIZE[0], "branches": [0]}},
                                        run={"tone_symbols": 13}, min_symbols=14),
                                   STREAM_ROWS + ("tone carriers against equal weights",)),
}
