"""Interpolation and filtering helpers."""

import numpy as np
from scipy import special

TAPS = 32
BETA = 9.0


PHASES = 2048
_table = None


def kernel_table():
    """Kaiser-windowed sinc weights for PHASES + 1 fractional delays, each summing to 1."""
    global _table
    if _table is None:
        half = TAPS // 2
        offsets = np.arange(-half + 1, half + 1)
        frac = np.arange(PHASES + 1) / PHASES
        t = offsets[None, :] - frac[:, None]
        window = special.i0(BETA * np.sqrt(np.clip(1 - (t / (half + 0.5)) ** 2, 0, 1))) / special.i0(BETA)
        weight = np.sinc(t) * window
        _table = weight / weight.sum(axis=1, keepdims=True)
    return _table


def interpolate(x, positions, chunk=1 << 16):
    """Band-limited value of x at fractional sample positions (zero outside)."""
    positions = np.asarray(positions, dtype=float)
    table = kernel_table()
    half = TAPS // 2
    padded = np.concatenate([np.zeros(half + 1, dtype=complex), x, np.zeros(half + 1, dtype=complex)])
    offsets = np.arange(-half + 1, half + 1)
    out = np.empty(len(positions), dtype=complex)
    for start in range(0, len(positions), chunk):
        pos = positions[start:start + chunk]
        base = np.floor(pos).astype(np.int64)
        scaled = (pos - base) * PHASES
        lower = np.minimum(np.floor(scaled).astype(np.int64), PHASES - 1)
        mix = (scaled - lower)[:, None]
        weight = (1 - mix) * table[lower] + mix * table[lower + 1]
        index = np.clip(base[:, None] + offsets[None, :] + half + 1, 0, len(padded) - 1)
        out[start:start + chunk] = np.sum(padded[index] * weight, axis=1)
    return out


def fft_mask(x, fs, pass_hz, stop_hz, centre_hz=0.0):
    """Filter x with a raised-cosine mask around centre_hz, applied by FFT."""
    n = len(x)
    f = np.fft.fftfreq(n, 1 / fs) - centre_hz
    a = np.abs(f)
    mask = np.ones(n)
    edge = (a > pass_hz) & (a < stop_hz)
    mask[edge] = 0.5 * (1 + np.cos(np.pi * (a[edge] - pass_hz) / (stop_hz - pass_hz)))
    mask[a >= stop_hz] = 0.0
    return np.fft.ifft(np.fft.fft(x) * mask)


def delay(x, samples):
    """Delay x by a possibly fractional number of samples, same length."""
    if samples == int(samples):
        d = int(samples)
        out = np.zeros_like(x)
        if d >= 0:
            out[d:] = x[:len(x) - d]
        else:
            out[:d] = x[-d:]
        return out
    return interpolate(x, np.arange(len(x)) - samples)
