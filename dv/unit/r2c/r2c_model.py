"""NumPy model of the scv_r2c mixer, halfband and channel filter."""
import re

import numpy as np

FS_MHZ = 128.0 / 7.0
NCO_W = 24
SINE_ADDR_W = 10
COEF_FRAC = 15
SAMPLE_MAX = (1 << 15) - 1


def read_tables(path):
    """Coefficient steps exactly as the RTL package holds them."""
    text = open(path).read()
    tables = {}
    for name in ("HB_COEF", "CF_COEF0", "CF_COEF1"):
        body = re.search(name + r" = \{(.*?)\};", text, re.S).group(1)
        words = [int(w, 16) for w in re.findall(r"16'h([0-9a-f]+)", body)]
        words = [w - (1 << 16) if w & 0x8000 else w for w in words]
        tables[name] = np.array(words[::-1], dtype=np.int64)
    return tables


def halfband_taps(tables):
    steps = tables["HB_COEF"]
    span = 4 * (len(steps) - 1) - 2
    taps = np.zeros(span + 1, dtype=np.int64)
    for s, coef in enumerate(steps[:-1]):
        taps[2 * s] = coef
        taps[span - 2 * s] = coef
    taps[span // 2] = steps[-1]
    return taps


def channel_taps(tables):
    phase0 = tables["CF_COEF0"]
    phase1 = tables["CF_COEF1"]
    half = len(phase0) - 1
    length = 4 * half + 1
    taps = np.zeros(length, dtype=np.int64)
    for s in range(half):
        taps[2 * s] = phase0[s]
        taps[length - 1 - 2 * s] = phase0[s]
    taps[2 * half] = phase0[half]
    for s in range(1, half + 1):
        taps[2 * s - 1] = phase1[s]
        taps[length - 1 - (2 * s - 1)] = phase1[s]
    return taps


def sine_table():
    entries = 1 << SINE_ADDR_W
    angle = 0.5 * np.pi * (np.arange(entries) + 0.5) / entries
    return np.round(np.sin(angle) * 32767).astype(np.int64)


def sin12(phase, table):
    quadrant = phase >> SINE_ADDR_W
    addr = phase & ((1 << SINE_ADDR_W) - 1)
    addr = np.where(quadrant & 1, (1 << SINE_ADDR_W) - 1 - addr, addr)
    value = table[addr]
    return np.where(quadrant >= 2, -value, value)


def nco_phases(count, zif, nco_freq):
    step = ((0 if zif else 1 << (NCO_W - 2)) + nco_freq) % (1 << NCO_W)
    return (np.arange(count, dtype=np.int64) * step) % (1 << NCO_W)


def round_shift(acc, shift):
    return np.floor_divide(acc + (1 << (shift - 1)), 1 << shift)


def saturate(values):
    return np.clip(values, -SAMPLE_MAX - 1, SAMPLE_MAX)


def fir_exact(taps, data):
    """Integer FIR with zero history, rounded and saturated like the RTL."""
    out = np.zeros(len(data), dtype=np.int64)
    padded = np.concatenate([np.zeros(len(taps) - 1, dtype=np.int64), data])
    for n in range(len(data)):
        window = padded[n:n + len(taps)][::-1]
        out[n] = int(np.dot(taps, window))
    return saturate(round_shift(out, COEF_FRAC))


def mix_exact(re, im, zif, nco_freq):
    table = sine_table()
    phase12 = nco_phases(len(re), zif, nco_freq) >> (NCO_W - 12)
    sin_v = sin12(phase12, table)
    cos_v = sin12((phase12 + 1024) & 4095, table)
    acc_re = re * cos_v + im * sin_v
    acc_im = im * cos_v - re * sin_v
    return round_shift(acc_re, 16), round_shift(acc_im, 16)


def chain_exact(tables, re, im, zif, nco_freq):
    """Bit-exact mixer, halfband and channel filter output (2 per decimated sample)."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    count = len(re) - len(re) % 2
    mix_re, mix_im = mix_exact(re[:count], im[:count], zif, nco_freq)
    hb = halfband_taps(tables)
    half_re = fir_exact(hb, mix_re)[1::2]
    half_im = fir_exact(hb, mix_im)[1::2]
    ch = channel_taps(tables)
    up_re = np.zeros(2 * len(half_re), dtype=np.int64)
    up_im = np.zeros(2 * len(half_im), dtype=np.int64)
    up_re[::2] = half_re
    up_im[::2] = half_im
    return fir_exact(ch, up_re), fir_exact(ch, up_im)


def chain_float(tables, re, im, zif, nco_freq):
    """Same chain through scipy.signal.lfilter in floating point, ideal NCO."""
    from scipy import signal
    re = np.asarray(re, dtype=float)
    im = np.asarray(im, dtype=float)
    count = len(re) - len(re) % 2
    phase = nco_phases(count, zif, nco_freq) >> (NCO_W - 12)
    mixed = 0.5 * (re[:count] + 1j * im[:count]) * np.exp(-2j * np.pi * (phase + 0.5) / 4096)
    hb = halfband_taps(tables) / float(1 << COEF_FRAC)
    half = signal.lfilter(hb, 1.0, mixed)[1::2]
    ch = channel_taps(tables) / float(1 << COEF_FRAC)
    up = np.zeros(2 * len(half), dtype=complex)
    up[::2] = half
    return signal.lfilter(ch, 1.0, up)


def blank_chain(blank):
    """Blank flags after both filters: the samples around each filter centre."""
    blank = np.asarray(blank, dtype=bool)
    count = len(blank) - len(blank) % 2
    padded = np.concatenate([np.zeros(64, dtype=bool), blank[:count]])
    half = []
    for k in range(count // 2):
        n = 2 * k + 1 + 64
        half.append(padded[n - 43] or padded[n - 42])
    half = np.concatenate([np.zeros(64, dtype=bool), np.array(half, dtype=bool)])
    out = []
    for k in range(count // 2):
        n = k + 64
        out.append(half[n - 34])
        out.append(half[n - 34] or half[n - 33])
    return np.array(out, dtype=bool)
