#!/usr/bin/env python3
"""Two-path plateaus with the mode and guard known, edges held to the span free of intersymbol interference."""
import argparse
import os

import numpy as np

import gen_presync

# name, mode, guard, snr_db, frac, echo delay, echo level in dB, lead, deadline in periods
CASES = [
    # Use case 1 paths in 2K and 8K
    ("2k_g4_echo80_isi", 0, 3, 20.0, 0.31, 410, 0.0, None, None),
    ("8k_g4_echo80_isi", 1, 3, 28.0, -0.12, 1638, 0.0, None, None),
    # The path_move channel before its fade: the -3 dB path tilts the plateau,
    # and the fourth window of the search must confirm
    ("8k_g4_echo73_3db", 1, 3, 28.0, 0.17, 1500, -3.0, 1000, 3.9),
    ("8k_g4_echo73_5db", 1, 3, 20.0, 0.11, 1500, -5.0, 1000, 3.9),
    # A weak echo late in the guard leaves little room before the first path
    ("2k_g4_echo78_6db", 0, 3, 30.0, 0.29, 400, -6.0, None, None),
]

# Field of the case header that bounds how early the leading edge may lie
EDGE_LOW_FIELD = 10


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    paths = []
    for name, mode, guard, snr_db, frac, echo, echo_db, lead, periods in CASES:
        path = gen_presync.make_case(rng, name, mode, guard, 0, snr_db, frac, echo, False, False, 5, 0, 0,
                                     False, 0, True, 0, args.out, 0, lead, periods, echo_db)
        # The leading edge must not lie before the span free of intersymbol
        # interference, which starts one guard before the echo
        guard_len = gen_presync.FFT_SIZE[mode] >> (5 - guard)
        with open(path) as f:
            lines = f.readlines()
        header = lines[0].split()
        header[EDGE_LOW_FIELD] = str(min(int(header[EDGE_LOW_FIELD]), guard_len - echo))
        lines[0] = " ".join(header) + "\n"
        with open(path, "w") as f:
            f.writelines(lines)
        paths.append(path)
    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(paths) + "\n")


if __name__ == "__main__":
    main()
