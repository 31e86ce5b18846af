"""Mode, guard and constellation constants."""

import functools

import numpy as np

ADC_RATE = 128e6 / 7
OFDM_RATE = 64e6 / 7
CYCLES_PER_SAMPLE = 46

FFT_SIZE = {0: 2048, 1: 8192}
ACTIVE = {0: 1705, 1: 6817}
DATA_CELLS = {0: 1512, 1: 6048}
CONTINUAL = {0: 45, 1: 177}
TPS_CARRIERS = {0: 17, 1: 68}
CPLIST_ENTRIES = {0: 64, 1: 256}
REGION = {0: "2k", 1: "8k"}
MODE_BY_NAME = {"2k": 0, "8k": 1}

# GUARD field: 0 1/32, 1 1/16, 2 1/8, 3 1/4
GUARD_DIVISOR = {0: 32, 1: 16, 2: 8, 3: 4}
GUARD_BY_NAME = {"g32": 0, "g16": 1, "g8": 2, "g4": 3}

BITPERM_LEN = 126
PILOT_BOOST = 4.0 / 3.0

# CONSTEL field and bits per cell
BITS_PER_CELL = {0: 2, 1: 4, 2: 6}
# ALPHA field to alpha value; 0 means non-hierarchical with alpha 1
ALPHA_VALUE = {0: 1, 1: 1, 2: 2, 3: 4}

NORM = {
    (0, 1): np.sqrt(2.0),
    (1, 1): np.sqrt(10.0), (1, 2): np.sqrt(20.0), (1, 4): np.sqrt(52.0),
    (2, 1): np.sqrt(42.0), (2, 2): np.sqrt(60.0), (2, 4): np.sqrt(108.0),
}


def fft_size(mode):
    return FFT_SIZE[mode]


def guard_len(mode, guard):
    return FFT_SIZE[mode] // GUARD_DIVISOR[guard]


def symbol_len(mode, guard):
    return FFT_SIZE[mode] + guard_len(mode, guard)


def norm_factor(constel, alpha_field):
    alpha = 1 if constel == 0 else ALPHA_VALUE[alpha_field]
    return NORM[(constel, alpha)]


def hierarchical(constel, alpha_field):
    return constel != 0 and alpha_field != 0


def beats_per_symbol(mode, constel, alpha_field):
    """HP and LP beats of one symbol (two soft values per beat)."""
    cells = DATA_CELLS[mode]
    bits = BITS_PER_CELL[constel]
    if hierarchical(constel, alpha_field):
        return cells, cells * (bits - 2) // 2
    return cells * bits // 2, 0


@functools.lru_cache(maxsize=None)
def carrier_bins(mode):
    """FFT bin of every active carrier, signed and modulo N."""
    n = FFT_SIZE[mode]
    k = np.arange(ACTIVE[mode])
    signed = k - (ACTIVE[mode] - 1) // 2
    bins = signed % n
    # Every caller shares these arrays, so they are made read-only
    signed.flags.writeable = False
    bins.flags.writeable = False
    return signed, bins
