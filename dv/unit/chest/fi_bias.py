#!/usr/bin/env python3
"""Stimulus and bias check of the frequency-interpolator bias test."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "postsync"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from ofdm_model import CarrierMap, symbol_cells  # noqa: E402
from scv_model import fi_tables  # noqa: E402

CELL_MAX = 2047
# Boosted pilots reach this level where the channel peaks, so the rounding of
# the 12-bit datapath stays as far below the bias as the cell format allows
PILOT_PEAK = 1950.0
PILOT_BOOST = 4.0 / 3.0
SYMBOLS = 8
LIMIT_DB = -45.0
# Branch gains of the two paths, 0 dB each
GAINS = ((1.0, np.exp(0.7j)), (np.exp(2.1j), np.exp(-1.3j)))
CASES = ("both", "early", "late")


def setup(mode, fi_set, case):
    cm = CarrierMap(mode)
    size = cm.fft_size
    centre = size // 32 + 3
    half = fi_tables.FI_SPAN[fi_set] * size / 2
    delays = {"both": (centre - half, centre + half), "early": (centre - half,),
              "late": (centre + half,)}[case]
    k = np.arange(cm.carriers)
    channel = np.zeros((2, cm.carriers), dtype=complex)
    for b in range(2):
        for gain, delay in zip(GAINS[b], delays):
            channel[b] += gain * np.exp(-2j * np.pi * k * delay / size)
    amplitude = np.floor(PILOT_PEAK / (PILOT_BOOST * np.abs(channel).max()))
    return cm, centre, amplitude * channel


def generate(args):
    cm, centre, channel = setup(args.mode, args.set, args.case)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    tps_state = np.ones(len(cm.tps_list))
    outputs = (SYMBOLS - 3) * cm.carriers
    with open(os.path.join(args.out, "cells_in.txt"), "w") as f:
        f.write(f"{SYMBOLS} {cm.carriers} {int(args.mode == '8k')} {args.set} {centre} {outputs}\n")
        for m in range(SYMBOLS):
            sp_phase = (200 + m) % 4
            tx = symbol_cells(cm, sp_phase, tps_state, rng)
            for k in range(cm.carriers):
                y = tx[k] * channel[:, k]
                parts = np.round([y[0].real, y[0].imag, y[1].real, y[1].imag]).astype(int)
                assert np.all(np.abs(parts) <= CELL_MAX), "cell saturates"
                f.write(f"{cm.kind(k, sp_phase)} {int(cm.ref_bit[k])} {int(cm.grid[k])} "
                        + " ".join(str(v) for v in parts) + "\n")
    np.save(os.path.join(args.out, "channel.npy"), channel)


def check(args):
    cm, _, _ = setup(args.mode, args.set, args.case)
    truth = np.load(os.path.join(args.dir, "channel.npy"))
    rows = np.loadtxt(os.path.join(args.dir, "h_out.txt"), dtype=np.int64, ndmin=2)
    expected = (SYMBOLS - 3) * cm.carriers
    if len(rows) != expected:
        print(f"FAIL {args.mode} set {args.set} {args.case}: {len(rows)} estimates, expected {expected}")
        return 1
    carrier = rows[:, 1]
    got = np.stack([rows[:, 2] + 1j * rows[:, 3], rows[:, 4] + 1j * rows[:, 5]])
    power = np.mean(np.abs(truth) ** 2, axis=1, keepdims=True)
    error = np.abs(got - truth[:, carrier]) ** 2 / power
    per_carrier = np.zeros(cm.carriers)
    np.maximum.at(per_carrier, carrier, error.max(axis=0))
    bias = 10 * np.log10(per_carrier + 1e-30)
    worst = int(np.argmax(bias))
    inner = bias[48:cm.carriers - 48].max()
    over = np.nonzero(bias > LIMIT_DB)[0]
    verdict = "pass" if len(over) == 0 else "FAIL"
    print(f"{verdict} {args.mode} set {args.set} {args.case}: worst bias {bias[worst]:.1f} dB "
          f"at carrier {worst}, {inner:.1f} dB away from the ends, limit {LIMIT_DB:.0f} dB"
          + (f", over the limit on carriers {over.tolist()[:12]}" if len(over) else ""))
    return 0 if len(over) == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    for name in ("gen", "check"):
        p = sub.add_parser(name)
        p.add_argument("--mode", choices=("2k", "8k"), required=True)
        p.add_argument("--set", type=int, choices=range(fi_tables.FI_SETS), required=True)
        p.add_argument("--case", choices=CASES, required=True)
    sub.choices["gen"].add_argument("--out", required=True)
    sub.choices["gen"].add_argument("--seed", type=int, default=1)
    sub.choices["check"].add_argument("--dir", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
