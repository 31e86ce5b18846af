#!/usr/bin/env python3
"""Stimulus and reference for the equalizer, demapper and deinterleaver in a chain."""
import argparse
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "eq"))
sys.path.insert(0, str(HERE.parent / "demap"))

import gen_eq  # noqa: E402
import gen_demap  # noqa: E402
from gen_deint import BITS, CELLS, expected_streams, make_tables  # noqa: E402

LAYOUTS = [(2, 0, 1), (1, 2, 1), (0, 0, 0), (2, 3, 1)]
PILOTS = 190
# Reset value of CFG_CHEST.NOISE_SHIFT, as tb_chain sets it
NOISE_SHIFT = 3


def make_symbols(rng):
    symbols = []
    for k, (constel, alpha_code, soft4) in enumerate(LAYOUTS):
        d = CELLS[0]
        n = d + PILOTS
        kinds = np.zeros(n, dtype=int)
        kinds[rng.choice(np.arange(n), PILOTS, replace=False)] = rng.choice([1, 2, 3], PILOTS)
        alpha = gen_demap.alpha_of(constel, alpha_code)
        pts = gen_demap.grid_points(constel, alpha)
        sym = (rng.choice(pts, n) * rng.choice([-1, 1], n) + 1j * rng.choice(pts, n) * rng.choice([-1, 1], n))
        x = sym / math.sqrt(gen_demap.NORM[(constel, alpha)])
        x[kinds != 0] = 4 / 3
        h = 300 * (rng.standard_normal((2, n)) + 1j * rng.standard_normal((2, n))) / math.sqrt(2)
        y = h * x + 2.0 * (rng.standard_normal((2, n)) + 1j * rng.standard_normal((2, n)))
        hq = np.round(h.real) + 1j * np.round(h.imag)
        yq = np.clip(np.round(y.real), -2047, 2047) + 1j * np.clip(np.round(y.imag), -2047, 2047)
        symbols.append(dict(count=2000 + k, constel=constel, alpha=alpha_code, soft4=soft4, odd=k % 2,
                            kinds=kinds, y=yq, h=hq))
    return symbols


def reference(symbols, tables):
    rows = []
    for s in symbols:
        n = len(s["kinds"])
        for i in range(n):
            rows.append(dict(count=s["count"], carrier=i, first=int(i == 0), last=int(i == n - 1), restart=0,
                             kind=int(s["kinds"][i]), constel=s["constel"], alpha=s["alpha"], ref=0,
                             y=s["y"][:, i], h=s["h"][:, i]))
    # chest delivers one cell every four cycles
    eq_out = gen_eq.reference(rows, NOISE_SHIFT, [4 * index for index in range(len(rows))])
    streams = []
    pos = 0
    for s in symbols:
        n = len(s["kinds"])
        alpha = gen_demap.alpha_of(s["constel"], s["alpha"])
        scale = math.sqrt(gen_demap.NORM[(s["constel"], alpha)])
        soft = []
        for i in range(n):
            if s["kinds"][i] != 0:
                continue
            x, csi, _ = eq_out[pos + i]
            xq = np.clip(np.round(x.real * 512), -2047, 2047) + 1j * np.clip(np.round(x.imag * 512), -2047, 2047)
            m = gen_demap.bit_metrics(xq.real / 512 * scale, xq.imag / 512 * scale, s["constel"], alpha)
            c = min(255, round(csi))
            soft.append([gen_demap.soft_value(m[e], c, s["soft4"])[0] if e < BITS[s["constel"]] else 0
                         for e in range(6)])
        pos += n
        sym = dict(mode=0, odd=s["odd"], constel=s["constel"], alpha=s["alpha"], soft=np.array(soft))
        streams.append(expected_streams(sym, tables))
    return streams


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--prefix", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    tables = make_tables(rng)
    symbols = make_symbols(rng)
    with open(args.prefix + "chain_tables.txt", "w") as f:
        for mode in (0, 1):
            f.write(" ".join(str(v) for v in tables["h"][mode]) + "\n")
        f.write(" ".join(str(v) for e in range(6) for v in tables["bits"][e]) + "\n")
    with open(args.prefix + "chain_cells.txt", "w") as f:
        f.write(f"{sum(len(s['kinds']) for s in symbols)}\n")
        for s in symbols:
            n = len(s["kinds"])
            last_data = int(np.nonzero(s["kinds"] == 0)[0][-1])
            for i in range(n):
                vals = [s["count"], i, int(s["kinds"][i]), int(i == 0), int(i == n - 1), s["constel"], s["alpha"],
                        s["soft4"], s["odd"], CELLS[0]]
                for b in range(2):
                    vals += [int(s["y"][b, i].real), int(s["y"][b, i].imag)]
                for b in range(2):
                    vals += [int(s["h"][b, i].real), int(s["h"][b, i].imag)]
                vals.append(int(i == last_data))
                f.write(" ".join(str(v) for v in vals) + "\n")
    np.save(args.prefix + "chain_seed.npy", np.array([args.seed]))


if __name__ == "__main__":
    main()
