#!/usr/bin/env python3
"""Guard correlator cases with one antenna dead: signal on one branch, noise alone on the other."""
import argparse
import os

import numpy as np

from gen_presync import FFT_SIZE, ofdm_symbols, sample_rows

# name, dead branch, mode, guard, blind, snr_db, symbols. The blind cases
# form a group of their own.
CASES = [
    ("dead1_2k_g1_30db_a", 1, 0, 0, 0, 30.0, 14),
    ("dead1_2k_g1_30db_b", 1, 0, 0, 0, 30.0, 14),
    ("dead1_2k_g1_30db_c", 1, 0, 0, 0, 30.0, 14),
    ("dead1_2k_g1_30db_d", 1, 0, 0, 0, 30.0, 14),
    ("dead0_2k_g1_30db_a", 0, 0, 0, 0, 30.0, 14),
    ("dead0_2k_g1_30db_b", 0, 0, 0, 0, 30.0, 14),
    ("dead0_2k_g1_30db_c", 0, 0, 0, 0, 30.0, 14),
    ("dead0_2k_g1_30db_d", 0, 0, 0, 0, 30.0, 14),
    ("dead1_2k_g2_30db_blind", 1, 0, 1, 1, 30.0, 10),
    ("dead0_2k_g4_30db_blind", 0, 0, 3, 1, 30.0, 10),
]


def make_case(rng, name, dead, mode, guard, blind, snr_db, symbols, out_dir):
    n = FFT_SIZE[mode]
    guard_len = n >> (5 - guard)
    period = n + guard_len
    lead = int(rng.integers(300, 1500))
    # A fraction of a quarter to three quarters of a carrier, either sign
    frac = float(rng.uniform(0.25, 0.75) * rng.choice([-1, 1]))
    signal = np.concatenate([np.zeros(lead, complex), ofdm_symbols(rng, mode, guard_len, symbols)])
    signal *= np.exp(2j * np.pi * frac * np.arange(len(signal)) / n)
    signal /= np.sqrt(np.mean(np.abs(signal[lead:]) ** 2))

    # The dead branch's AGC raises its noise to the live branch's level
    noise_rms = 10 ** (-snr_db / 20)
    branches = []
    for b in range(2):
        noise = (rng.standard_normal(len(signal)) + 1j * rng.standard_normal(len(signal))) / np.sqrt(2)
        if b == dead:
            branches.append(noise * np.sqrt(1 + noise_rms ** 2))
        else:
            branches.append(np.exp(2j * np.pi * rng.random()) * signal + noise_rms * noise)

    base = int(rng.integers(2 ** 32 - 20000, 2 ** 32 - 1000))
    first_start = (base + lead + guard_len) % 2 ** 32
    # Limits of a clean single path, as for two live branches
    deadline = lead + 4 * period
    edge_low = guard_len // 4 + guard_len // 8 + 8
    start_low = 5
    start_high = 5
    track = 0 if blind else 1
    path = os.path.join(out_dir, f"case_{name}.txt")
    with open(path, "w") as f:
        f.write(f"{name} {blind} {mode} {guard} {base} {first_start} {period} "
                f"{int(round(frac * 65536))} {deadline} {track} {edge_low} {start_low} {start_high} "
                f"1 0 {period * 1000} -1 -1 0 0 -1 0 {len(signal)}\n")
        for words in sample_rows(branches):
            f.write(" ".join(f"{w:x}" for w in words) + "\n")
    return path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--blind", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed + 1000)
    paths = [make_case(rng, *case, args.out) for case in CASES if case[4] == int(args.blind)]
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(paths) + "\n")


if __name__ == "__main__":
    main()
