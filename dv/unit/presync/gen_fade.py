#!/usr/bin/env python3
"""Guard correlator cases where one live branch fades for a moment during the first guard peak."""
import argparse
import os

import numpy as np

from gen_presync import FFT_SIZE, ofdm_symbols, sample_rows

# name, faded branch, mode, guard, snr_db, symbols
CASES = [
    ("fade0_2k_g4_30db", 0, 0, 3, 30.0, 8),
    ("fade1_2k_g4_30db", 1, 0, 3, 30.0, 8),
]


def make_case(rng, name, faded, mode, guard, snr_db, symbols, out_dir):
    n = FFT_SIZE[mode]
    guard_len = n >> (5 - guard)
    period = n + guard_len
    window = n >> 5
    lead = int(rng.integers(300, 1500))
    frac = float(rng.uniform(0.25, 0.75) * rng.choice([-1, 1]))
    signal = np.concatenate([np.zeros(lead, complex), ofdm_symbols(rng, mode, guard_len, symbols)])
    signal *= np.exp(2j * np.pi * frac * np.arange(len(signal)) / n)
    signal /= np.sqrt(np.mean(np.abs(signal[lead:]) ** 2))

    # The faded branch loses its signal over the first half of the end of the
    # first symbol, so the rising half of the first guard peak sees only the
    # other branch. Its noise stays.
    fade_start = lead + n
    fade_stop = fade_start + guard_len // 2 + window
    noise_rms = 10 ** (-snr_db / 20)
    branches = []
    for b in range(2):
        noise = (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal))) / np.sqrt(2)
        x = np.exp(2j * np.pi * rng.random()) * signal
        if b == faded:
            x[fade_start:fade_stop] = 0
        branches.append(x + noise_rms * noise)

    base = int(rng.integers(2 ** 32 - 20000, 2 ** 32 - 1000))
    first_start = (base + lead + guard_len) % 2 ** 32
    deadline = lead + 5 * period
    edge_low = guard_len // 4 + guard_len // 8 + 8
    # Both branches are live, so from one lag after the fade both weights are
    # one: the peak at the end of the first guard after the fade has both
    # branches at full level
    weights_from = fade_stop + n
    path = os.path.join(out_dir, f"case_{name}.txt")
    with open(path, "w") as f:
        f.write(f"{name} 0 {mode} {guard} {base} {first_start} {period} "
                f"{int(round(frac * 65536))} {deadline} 0 {edge_low} 5 5 "
                f"1 0 {period * 1000} -1 -1 0 0 -1 0 {len(signal)} {weights_from}\n")
        for words in sample_rows(branches):
            f.write(" ".join(f"{w:x}" for w in words) + "\n")
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed + 2000)
    paths = [make_case(rng, *case, args.out) for case in CASES]
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(paths) + "\n")


if __name__ == "__main__":
    main()
