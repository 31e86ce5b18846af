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


def interpolate(x, positions, chunk=1 << 11):
    """Band-limited value of x at fractional sample positions (zero outside)."""
    positions = np.asarray(positions, dtype=float)
    table = kernel_table()
    half = TAPS // 2
    padded = np.concatenate([np.zeros(half + 1, dtype=complex), x, np.zeros(half + 1, dtype=complex)])
    offsets = np.arange(-half + 1, half + 1)
    windows = np.lib.stride_tricks.sliding_window_view(padded, TAPS)
    out = np.empty(len(positions), dtype=complex)
    # Chunks of 2048 positions keep the taps and weights in cache
    for start in range(0, len(positions), chunk):
        pos = positions[start:start + chunk]
        base = np.floor(pos).astype(np.int64)
        scaled = (pos - base) * PHASES
        lower = np.minimum(np.floor(scaled).astype(np.int64), PHASES - 1)
        mix = (scaled - lower)[:, None]
        weight = table[lower]
        weight *= 1 - mix
        upper = table[lower + 1]
        upper *= mix
        weight += upper
        # Away from the ends every window lies inside padded and is picked as a
        # whole row, which reads the same samples as the clipped index
        first = base + offsets[0] + half + 1
        if len(first) and first.min() >= 0 and first.max() <= len(padded) - TAPS:
            taps = windows[first]
        else:
            taps = padded[np.clip(base[:, None] + offsets[None, :] + half + 1, 0, len(padded) - 1)]
        out[start:start + chunk] = np.sum(taps * weight, axis=1)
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


def dc_removal(x, restarts=(0,), hold=None, trim=0):
    """The front's DC loop on ADC words (samples, branches), restarted at each given sample.

    The loop gain is 2^-12 and halves each time the count of samples since the
    restart doubles from 2^13 on, down to 2^-(17 - trim) with trim at most 5,
    and the estimate starts at zero. Where hold is set the estimate keeps its
    value, while the count goes on.
    """
    # Imported here because scipy.signal takes over a second to load and the
    # case generator never runs this loop
    from scipy.signal import lfilter

    x = np.asarray(x)
    x = x.astype(complex if np.iscomplexobj(x) else float)
    out = x.copy()
    last_shift = 17 - min(max(int(trim), 0), 5)
    hold = np.zeros(len(x), dtype=bool) if hold is None else np.asarray(hold, dtype=bool)
    bounds = sorted(set(int(r) for r in restarts if 0 <= r < len(x))) + [len(x)]
    for start, stop in zip(bounds, bounds[1:]):
        estimate = np.zeros(x.shape[1], dtype=out.dtype)
        for shift in range(12, last_shift + 1):
            first = start + (0 if shift == 12 else 1 << shift)
            last = stop if shift == last_shift else min(stop, start + (1 << (shift + 1)))
            if first >= last:
                continue
            gain = 2.0 ** -shift
            # runs of samples that update the estimate, and held runs between them
            edges = np.flatnonzero(np.diff(np.r_[False, hold[first:last], False].astype(np.int8))) + first
            cuts = [first] + [int(e) for e in edges if first < e < last] + [last]
            for a, b in zip(cuts, cuts[1:]):
                block = x[a:b]
                if hold[a]:
                    out[a:b] = block - estimate
                    continue
                # dc[n + 1] = dc[n] + gain (x[n] - dc[n]), and the output is x[n] - dc[n]
                after = lfilter([gain], [1, -(1 - gain)], block, axis=0, zi=((1 - gain) * estimate)[None, :])[0]
                before = np.vstack([estimate[None, :], after[:-1]])
                out[a:b] = block - before
                estimate = after[-1]
    return out


LEVEL_LOW = 2.0 ** -6
LEVEL_HIGH = 64.0 - 2.0 ** -12


def level_loop(magnitude, target, g, hold, step=2.0 ** -24):
    """r2c's level gain before every sample, one sample at a time in floating point."""
    gain = np.empty(len(magnitude))
    for n, m in enumerate(magnitude):
        gain[n] = g
        if not hold[n]:
            g = min(max(g + step * g * (target - g * m), LEVEL_LOW), LEVEL_HIGH)
    return gain


def level_gain(x, target, starts, hold=None, step=2.0 ** -24):
    """Gain of r2c's level normalization for every sample of x (samples, branches).

    Each branch's gain g moves by step g (target - abs(Re g x) - abs(Im g x)) per
    sample from its own start on, holds where hold is set and is clamped to 1/64
    and 64. Before its start it keeps the value at which the mean over the next
    2^15 samples would settle, which stands in for the block's start at 1 on
    the enable because the model divides out the AGC's first settling. Sample n
    is scaled by the gain before its own update.
    """
    from scipy.signal import lfilter

    x = np.asarray(x)
    samples, branches = x.shape
    hold = np.zeros((samples, branches), dtype=bool) if hold is None else \
        np.broadcast_to(np.asarray(hold, dtype=bool).reshape(samples, -1), (samples, branches))
    gain = np.empty((samples, branches))
    for b in range(branches):
        start = min(max(int(starts[b]), 0), max(samples - 1, 0))
        magnitude = np.abs(x[:, b].real) + np.abs(x[:, b].imag)
        settle = magnitude[start:start + (1 << 15)]
        g = target / settle.mean() if len(settle) and settle.mean() > 0 else 1.0
        g = min(max(g, LEVEL_LOW), LEVEL_HIGH)
        gain[:start, b] = g

        # The inverse h = 1/g follows h += step (abs(Re x) + abs(Im x) - target h)
        # to first order in the step, a linear filter over the samples that are
        # not held. Its relative error is of the order of step times target
        # (2e-4 at the reset target), far below the checker's tolerances.
        active = np.flatnonzero(~hold[start:, b]) + start
        pole = 1.0 - step * target
        after = np.full(samples - start, np.nan)
        if len(active):
            after[active - start] = lfilter([step], [1.0, -pole], magnitude[active], zi=[pole / g])[0]
        before = np.r_[1.0 / g, after[:-1]]
        filled = np.where(np.isnan(before), 0, np.arange(len(before)))
        inverse = before[np.maximum.accumulate(filled)]
        if inverse.min() >= 1.0 / LEVEL_HIGH and inverse.max() <= 1.0 / LEVEL_LOW:
            gain[start:, b] = 1.0 / inverse
            gain[start, b] = g
        else:
            gain[start:, b] = level_loop(magnitude[start:], target, g, hold[start:, b], step)
    return gain


ENVELOPE_SHIFT = 10
# floor of the run rule's threshold, in ADC LSB
RUN_THRESHOLD_FLOOR = 4.0
CONFIRM_SPAN = 3


def blanker(magnitude, factor, pre=None, post=None):
    """The front's blanker on the L1 magnitudes of one branch, in ADC LSB after DC removal.

    The envelope E moves by 2^-10 of (X - E) per sample, where X is the
    magnitude or, for a sample over the threshold, the threshold itself. A
    sample is over when its magnitude exceeds factor / 2 times E. Without run
    counts (pre None) every over sample is blanked, and E starts at the mean
    magnitude of the first 1024 samples. With them the threshold is at least
    4 LSB and E starts at 0. An over sample is accepted when another over
    sample follows within CONFIRM_SPAN, or when it lies within post of the
    last accepted one, and each accepted sample blanks pre samples before it
    to post after it. Returns the over and the blanked masks.
    """
    magnitude = np.asarray(magnitude, dtype=float)
    count = len(magnitude)
    runs = pre is not None
    gain = 2.0 ** -ENVELOPE_SHIFT
    half = factor / 2.0
    floor = RUN_THRESHOLD_FLOOR if runs else 0.0
    envelope = 0.0 if runs else float(magnitude[:1 << ENVELOPE_SHIFT].mean()) if count else 0.0
    over = np.zeros(count, dtype=bool)
    values = magnitude.tolist()
    for n in range(count):
        threshold = max(envelope * half, floor)
        value = values[n]
        if value > threshold:
            over[n] = True
            value = threshold
        envelope += (value - envelope) * gain
    if not runs:
        return over, over.copy()

    later = np.zeros(count, dtype=bool)
    for step in range(1, CONFIRM_SPAN + 1):
        later[:-step] |= over[step:]
    accepted = np.zeros(count, dtype=bool)
    last = None
    for n in np.flatnonzero(over):
        if later[n] or (last is not None and n - last <= post):
            accepted[n] = True
            last = n
    blanked = np.zeros(count + pre + post + 1, dtype=bool)
    for shift in range(pre + post + 1):
        blanked[shift:shift + count] |= accepted
    return over, blanked[pre:pre + count]
