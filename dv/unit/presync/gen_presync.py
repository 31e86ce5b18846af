#!/usr/bin/env python3
"""OFDM-like test signals for the guard correlator, with the expected results."""
import argparse
import os

import numpy as np
from scipy import signal as sps

FFT_SIZE = {0: 2048, 1: 8192}
CARRIERS = {0: 1705, 1: 6817}
RMS = 3000.0

# name, mode, guard, blind, snr_db, frac, echo_delay, impulses, track, symbols, noise_symbols,
# clock offset in ppm, reset in mid-traffic, timing step in samples, impulses blanked,
# retry (0 none, 1 wide from the start, 2 wide after a failed first attempt)
CASES = [
    ("2k_g4_config", 0, 3, 0, 15.0, 0.23, 0, False, False, 6, 0, 0, True, 0, True, 0),
    ("2k_g1_blind", 0, 0, 1, 15.0, -0.31, 0, False, False, 6, 0, 0, False, 0, True, 0),
    ("2k_g3_blind_5db", 0, 2, 1, 5.0, 0.47, 0, False, False, 6, 0, 0, False, 0, True, 0),
    ("2k_g2_blind_100ppm", 0, 1, 1, 15.0, 0.45, 0, False, False, 6, 0, 100, False, 0, True, 0),
    ("2k_g1_impulse", 0, 0, 0, 15.0, 0.12, 0, True, False, 7, 0, 0, False, 0, True, 0),
    ("2k_g4_echo_track", 0, 3, 0, 15.0, -0.08, 200, False, True, 8, 3, 0, False, 0, True, 0),
    ("8k_g3_config", 1, 2, 0, 15.0, 0.41, 0, False, False, 4, 0, 0, False, 0, True, 0),
    ("8k_g2_blind", 1, 1, 1, 15.0, -0.17, 0, False, False, 5, 0, -100, False, 0, True, 0),
    ("8k_g4_echo80_blind", 1, 3, 1, 15.0, 0.29, 1638, False, False, 5, 0, 0, False, 0, True, 0),
    ("noise_blind", 0, 0, 1, 15.0, 0.0, 0, False, False, 0, 14, 0, False, 0, True, 0),
    ("2k_g4_step_track", 0, 3, 0, 15.0, 0.19, 0, False, True, 10, 0, 0, False, 300, True, 0),
    ("2k_g1_impulse_raw_blind", 0, 0, 1, 15.0, -0.21, 0, True, False, 10, 0, 0, False, 0, False, 2),
    ("2k_g1_impulse_wide_blind", 0, 0, 1, 15.0, 0.36, 0, True, False, 7, 0, 0, False, 0, True, 1),
    # Symbols 99 samples further apart than the guard says: the peak moves by
    # more than the first attempt's tolerance (66) every period, and only the
    # retry's wider window (132) confirms it. The run centre scatters by about
    # 5 samples from window to window at guard 1/32 and 14 at guard 1/4, so
    # only the longer guard leaves room between the two tolerances.
    ("2k_g4_spacing_retry", 0, 3, 0, 15.0, 0.07, 0, False, False, 11, 0, 0, False, 0, True, 2, 99),
    # Use case 1 paths with the mode and guard known: the maximum wanders over
    # the plateau, and the search must still confirm within four periods
    ("8k_g4_echo80_config", 1, 3, 0, 20.0, 0.23, 1638, False, False, 5, 0, 0, False, 0, True, 0),
    # Clean single paths with almost no frequency offset: nearly every sign
    # product agrees, so the real part of the peak runs close to the full
    # scale of the running sums
    ("2k_g1_clean_30db", 0, 0, 0, 30.0, 0.01, 0, False, False, 6, 0, 0, False, 0, True, 0),
    ("2k_g4_clean_30db", 0, 3, 0, 30.0, -0.01, 0, False, False, 6, 0, 0, False, 0, True, 0),
    ("2k_g2_clean_30db_blind", 0, 1, 1, 30.0, 0.0, 0, False, False, 6, 0, 0, False, 0, True, 0),
    # Noiseless, no frequency offset: every sign product over the guard agrees,
    # so the real part of the running sum reaches its full scale of two
    # branches times the guard length at the peak
    ("2k_g1_noiseless", 0, 0, 0, 300.0, 0.0, 0, False, False, 6, 0, 0, False, 0, True, 0),
    # Guard peaks a few samples after the end of the first ready window, so
    # that window holds only the rising edge and the next one starts on the
    # peak itself. The search must confirm from the next peak as usual.
    ("2k_g1_edge_blind", 0, 0, 1, 15.0, 0.43, 0, False, False, 6, 0, -21.9, False, 0, True, 0, 0, 2116),
    ("2k_g1_edge_74ppm_blind", 0, 0, 1, 15.0, 0.24, 0, False, False, 6, 0, -74.1, False, 0, True, 0, 0, 2119),
    ("2k_g1_edge_config", 0, 0, 0, 30.0, 0.39, 0, False, False, 6, 0, -5.0, False, 0, True, 0, 0, 2114),
    # Guard peak 200 samples into the first ready window. That is more than
    # two guards (128 samples) in, so the next window may confirm it, within
    # three periods of the first symbol.
    ("2k_g1_early200_blind", 0, 0, 1, 15.0, -0.27, 0, False, False, 5, 0, 0, False, 0, True, 0, 0, 201, 3),
]
# The timing step is inserted after this many symbols, once tracking has begun
STEP_SYMBOL = 6
# A first attempt without a confirmed peak is given up after this many periods
# of the signal. The retry must confirm within one search of the sequencer,
# whose bound is four 8K symbols at guard 1/4.
ATTEMPT_PERIODS = 5
SEARCH_SAMPLES = 4 * 10240


def ofdm_symbols(rng, mode, guard_len, count, spacing=0):
    """Random 16-QAM on the active carriers, IFFT and cyclic prefix."""
    n = FFT_SIZE[mode]
    k = CARRIERS[mode]
    levels = np.array([-3, -1, 1, 3])
    out = []
    for _ in range(count):
        cells = rng.choice(levels, k) + 1j * rng.choice(levels, k)
        spectrum = np.zeros(n, complex)
        bins = (np.arange(k) - (k - 1) // 2) % n
        spectrum[bins] = cells
        body = np.fft.ifft(spectrum)
        out.append(np.concatenate([body[-guard_len:], body, np.zeros(spacing, complex)]))
    return np.concatenate(out)



def sample_rows(branches, blank=None):
    """Bench input words of both branches per sample: I, Q and the blank flag."""
    rows = []
    for i in range(len(branches[0])):
        words = []
        for b in range(2):
            flagged = blank is not None and blank[b, i]
            value = 0 if flagged else branches[b][i] * RMS
            re = int(np.clip(np.round(value.real), -32768, 32767)) & 0xFFFF
            im = int(np.clip(np.round(value.imag), -32768, 32767)) & 0xFFFF
            words += [re, im, int(flagged)]
        rows.append(words)
    return rows

def make_case(rng, name, mode, guard, blind, snr_db, frac, echo, impulses, track, symbols,
              noise_symbols, ppm, reset, step, blanked, retry, out_dir, spacing=0, lead=None,
              periods=None, echo_db=0.0):
    n = FFT_SIZE[mode]
    guard_len = n >> (5 - guard)
    period = n + guard_len + spacing
    lead = int(rng.integers(300, 1500)) if lead is None else lead
    signal = ofdm_symbols(rng, mode, guard_len, symbols, spacing) if symbols else np.zeros(0, complex)
    # A timing step: noise only for `step` samples between two symbols, so
    # every later symbol starts that much later
    step_at = -1
    if step:
        split = STEP_SYMBOL * period
        signal = np.concatenate([signal[:split], np.zeros(step, complex), signal[split:]])
    quiet = noise_symbols * period
    signal = np.concatenate([np.zeros(lead, complex), signal, np.zeros(quiet, complex)])
    if echo:
        signal = signal + 10 ** (echo_db / 20) * np.concatenate([np.zeros(echo, complex), signal[:-echo]])
    if ppm:
        # Receiver clock fast by ppm: more samples per symbol
        stretch = 1 + ppm * 1e-6
        signal = sps.resample(signal, int(round(len(signal) * stretch)))
        lead = int(round(lead * stretch))
    t = np.arange(len(signal))
    signal = signal * np.exp(2j * np.pi * frac * t / n)
    if symbols:
        signal /= np.sqrt(np.mean(np.abs(signal[lead:len(signal) - quiet]) ** 2))

    base = int(rng.integers(2 ** 32 - 20000, 2 ** 32 - 1000))
    blank = np.zeros((2, len(signal)), bool)
    branches = []
    for b in range(2):
        gain = np.exp(2j * np.pi * rng.random()) * (0.6 + 0.4 * rng.random())
        noise_rms = 10 ** (-snr_db / 20)
        noise = noise_rms * (rng.standard_normal(len(signal))
                             + 1j * rng.standard_normal(len(signal))) / np.sqrt(2)
        x = gain * signal + noise
        if impulses:
            # 20 samples at +20 dB across the end of each guard, blanked or
            # passed on with the blanker off
            for s in range(symbols):
                first = lead + s * period + guard_len - 10
                x[first:first + 20] = 10.0 * np.exp(2j * np.pi * rng.random(20))
                blank[b, first:first + 20] = blanked
        branches.append(x)

    rows = sample_rows(branches, blank)

    stretch = 1 + ppm * 1e-6
    first_start = (base + lead + int(round(guard_len * stretch))) % 2 ** 32
    if step:
        step_at = (base + lead + STEP_SYMBOL * period) % 2 ** 32
    frac_word = int(round(frac * 65536))
    # Expected accuracy. The plateau edge sits early by about a quarter of
    # the guard, an impulse cuts up to 10 terms off the peak, and at 8K a
    # clock offset of 100 ppm slides the guard copy by 0.9 samples against
    # its original, which leaves about a third of the correlation.
    slow_8k = mode == 1 and ppm != 0
    # With the mode and guard known, two paths at least half a guard apart
    # confirm within four periods like a single path
    deadline = lead + (5 if (echo and (blind or echo < guard_len // 2)) or impulses else 4) * period
    if periods:
        deadline = lead + int(periods * period)
    retry_at = lead + ATTEMPT_PERIODS * period if retry == 2 else -1
    if retry == 2:
        deadline = retry_at + SEARCH_SAMPLES
    edge_low = guard_len // 4 + guard_len // 8 + (18 if impulses else 8)
    edge_low += guard_len // 8 if snr_db < 10 else 0
    edge_low += guard_len // 4 if slow_8k else 0
    # With extra spacing the two-window average of the peak lands half the
    # spacing early
    start_low = 20 + spacing // 2 if impulses or spacing else (8 if mode else 5) + (guard_len // 16 if snr_db < 10 else 0)
    start_low += guard_len // 16 if slow_8k else 0
    start_high = echo + 8 if echo else (8 if mode else 5) + (5 if snr_db < 10 else 0)
    start_high += guard_len // 16 if slow_8k else 0
    # A reset after the first symbol; the correlator must find the signal again
    reset_at = lead + period + period // 3 if reset else -1
    if reset:
        deadline = reset_at + n + 3 * period
    path = os.path.join(out_dir, f"case_{name}.txt")
    with open(path, "w") as f:
        f.write(f"{name} {blind} {mode} {guard} {base} {first_start} {period} {frac_word} "
                f"{deadline} {int(track)} {edge_low} {start_low} {start_high} {int(symbols > 0)} "
                f"{noise_symbols} {int(round(period * stretch * 1000))} {reset_at} {step_at} {step} "
                f"{int(retry == 1)} {retry_at} {int(spacing > 0)} {len(rows)}\n")
        for words in rows:
            f.write(" ".join(f"{w:x}" for w in words) + "\n")
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    paths = [make_case(rng, *case[:16], args.out, *case[16:]) for case in CASES]
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(paths) + "\n")


if __name__ == "__main__":
    main()
