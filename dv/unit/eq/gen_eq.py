#!/usr/bin/env python3
"""Random two-branch channels for the equalizer testbench and the MRC reference."""
import argparse

import numpy as np

CELL_MAX = 2047
EQ_FRAC = 9
EQ_MAX = 2047
CSI_MAX = 255
KIND_DATA, KIND_SP, KIND_CP, KIND_TPS = 0, 1, 2, 3


def qam64(rng, n):
    levels = np.array([-7, -5, -3, -1, 1, 3, 5, 7])
    pts = rng.choice(levels, n) + 1j * rng.choice(levels, n)
    return pts / np.sqrt(42.0)


def make_symbols(rng, symbols, cells, carriers_max=6817):
    rows = []
    for s in range(symbols):
        carriers = np.sort(rng.choice(np.arange(carriers_max), cells, replace=False))
        kinds = rng.choice([KIND_DATA] * 8 + [KIND_SP, KIND_CP, KIND_TPS], cells)
        level = rng.choice([60.0, 250.0, 600.0])
        h = level * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells))) / np.sqrt(2)
        # Deep fades on one branch, a lost branch and a cell with no channel at all
        fade = rng.random(cells) < 0.05
        h[0, fade] *= 0.01
        h[1, rng.random(cells) < 0.03] = 0
        h[:, rng.integers(cells)] = 0
        x = qam64(rng, cells)
        x[kinds != KIND_DATA] = rng.choice([4 / 3, -4 / 3, 1, -1], (kinds != KIND_DATA).sum())
        noise = 0.05 * level * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells)))
        y = h * x + noise
        hq = np.clip(np.round(h.real), -CELL_MAX, CELL_MAX) + 1j * np.clip(np.round(h.imag), -CELL_MAX, CELL_MAX)
        yq = np.clip(np.round(y.real), -CELL_MAX, CELL_MAX) + 1j * np.clip(np.round(y.imag), -CELL_MAX, CELL_MAX)
        restart = 1 if s == 3 else 0
        mode = int(rng.integers(2))
        for i in range(cells):
            rows.append(dict(count=100 + s, carrier=int(carriers[i]), kind=int(kinds[i]),
                             first=int(i == 0), last=int(i == cells - 1), restart=restart, mode=mode,
                             y=yq[:, i], h=hq[:, i]))
    return rows


def reference(rows):
    """Float MRC, then CSI scaled by the previous symbol's data-cell mean."""
    out = []
    prev = None
    run_sum = run_cnt = 0.0
    running = True
    for r in rows:
        h, y = r["h"], r["y"]
        den = float(np.sum(np.abs(h) ** 2))
        num = np.sum(np.conj(h) * y)
        if den == 0:
            x = 0j
        else:
            x = num / den
        if r["first"]:
            running = bool(r["restart"]) or prev is None
            run_sum = run_cnt = 0.0
        if running:
            mean = (run_sum + den) / (run_cnt + 1)
        else:
            mean = prev[0] / prev[1]
        csi = 0.0 if den == 0 else 64.0 * den / mean
        if r["kind"] == KIND_DATA:
            run_sum += den
            run_cnt += 1
        if r["last"] and run_cnt > 0 and run_sum > 0:
            prev = (run_sum, run_cnt)
        out.append((x, csi))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=6)
    parser.add_argument("--cells", type=int, default=400)
    parser.add_argument("--carriers", type=int, default=6817)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    rows = make_symbols(rng, args.symbols, args.cells, args.carriers)
    with open(args.out, "w") as f:
        f.write(f"{len(rows)}\n")
        for r in rows:
            vals = [r["count"], r["carrier"], r["kind"], r["first"], r["last"], r["restart"], r["mode"]]
            for b in range(2):
                vals += [int(r["y"][b].real), int(r["y"][b].imag)]
            for b in range(2):
                vals += [int(r["h"][b].real), int(r["h"][b].imag)]
            f.write(" ".join(str(v) for v in vals) + "\n")


if __name__ == "__main__":
    main()
