#!/usr/bin/env python3
"""Equalized cells for every constellation, alpha and soft width, and the bit-metric reference."""
import argparse
import math

import numpy as np

EQ_FRAC = 9
KIND_DATA = 0
NORM = {(0, 1): 2, (1, 1): 10, (1, 2): 20, (1, 4): 52, (2, 1): 42, (2, 2): 60, (2, 4): 108}
LEVELS = {0: 1, 1: 2, 2: 4}
# Idle cycles after a symbol cut short
PAUSE = 3000
BITS = {0: 2, 1: 4, 2: 6}


def alpha_of(constel, alpha_code):
    if constel == 0:
        return 1
    return {0: 1, 1: 1, 2: 2, 3: 4}[alpha_code]


def grid_points(constel, alpha):
    return np.array([alpha + 2 * k for k in range(LEVELS[constel])], dtype=float)


def bit_metrics(u_re, u_im, constel, alpha):
    """Metrics of bits y0..y5 before CSI weighting, per the soft-value rules."""
    m = np.zeros(6)
    m[0], m[1] = u_re, u_im
    for axis, u in enumerate((u_re, u_im)):
        a = abs(u)
        if constel == 1:
            m[2 + axis] = a - (alpha + 1)
        elif constel == 2:
            m[2 + axis] = a - (alpha + 3)
            m[4 + axis] = abs(a - (alpha + 3)) - 2
    return m


def soft_value(metric, csi, soft4):
    value = metric * csi / 64.0 * (2 if soft4 else 1)
    limit = 7 if soft4 else 3
    rounded = math.floor(abs(value) + 0.5) * (1 if value >= 0 else -1)
    return int(max(-limit, min(limit, rounded))), value


def nearest(u, constel, alpha):
    pts = grid_points(constel, alpha)
    p = pts[np.argmin(np.abs(pts - abs(u)))]
    return p, abs(u) - p


def make_cells(rng, cells_per_symbol):
    rows = []
    count = 500
    combos = [(c, a, s) for c in range(3) for a in range(4) for s in range(2)]
    rng.shuffle(combos)
    # One symbol of noise alone, whose MER is below 0 dB and reads 0
    combos.append((0, 0, 1))
    # Two symbols cut short upstream: the first one ends in silence, the second
    # one runs straight into the next symbol
    combos += [(2, 0, 1), (1, 0, 1), (2, 2, 0)]
    truncated = {len(combos) - 3: PAUSE, len(combos) - 2: 0}
    for k, (constel, alpha_code, soft4) in enumerate(combos):
        alpha = alpha_of(constel, alpha_code)
        norm = NORM[(constel, alpha)]
        noise = 2.0 if k == len(combos) - 4 else rng.choice([0.02, 0.08, 0.3])
        n = cells_per_symbol
        kinds = rng.choice([KIND_DATA] * 6 + [1, 2, 3], n)
        # The last carrier is usually a pilot, sometimes a data cell
        kinds[-1] = rng.choice([KIND_DATA, 2])
        pts = grid_points(constel, alpha)
        sym = (rng.choice(pts, n) * rng.choice([-1, 1], n) + 1j * rng.choice(pts, n) * rng.choice([-1, 1], n))
        x = sym / math.sqrt(norm) + noise * (rng.standard_normal(n) + 1j * rng.standard_normal(n)) / math.sqrt(2)
        # A few cells far outside the constellation
        x[rng.random(n) < 0.02] *= 6
        xq_re = np.clip(np.round(x.real * (1 << EQ_FRAC)), -2047, 2047).astype(int)
        xq_im = np.clip(np.round(x.imag * (1 << EQ_FRAC)), -2047, 2047).astype(int)
        csi = rng.integers(0, 256, n)
        csi[rng.random(n) < 0.3] = 64
        carriers = np.sort(rng.choice(np.arange(1705), n, replace=False))
        mode = int(rng.integers(2))
        cut = k in truncated
        if cut:
            kinds[n // 2] = KIND_DATA
        # Chest marks the last data cell, which a symbol cut short never reaches
        last_data = int(np.nonzero(kinds == KIND_DATA)[0][-1])
        for i in range(n // 2 + 1 if cut else n):
            pause = truncated[k - 1] if (k - 1 in truncated and i == 0) else 0
            rows.append(dict(count=count, carrier=int(carriers[i]), kind=int(kinds[i]), first=int(i == 0),
                             last=int(i == n - 1), constel=constel, alpha=alpha_code, soft4=soft4, mode=mode,
                             x_re=int(xq_re[i]), x_im=int(xq_im[i]), csi=int(csi[i]), pause=pause,
                             last_data=int(i == last_data and not cut)))
        count += 1
    return rows


def reference(rows):
    """Soft cells (data only) and MER per symbol."""
    cells = []
    mers = []
    sig = err = 0.0
    index = 0
    for r in rows:
        if r["first"]:
            sig = err = 0.0
            index = 0
        alpha = alpha_of(r["constel"], r["alpha"])
        scale = math.sqrt(NORM[(r["constel"], alpha)]) / (1 << EQ_FRAC)
        u_re, u_im = r["x_re"] * scale, r["x_im"] * scale
        if r["kind"] == KIND_DATA:
            m = bit_metrics(u_re, u_im, r["constel"], alpha)
            soft = []
            for e in range(6):
                if e < BITS[r["constel"]]:
                    soft.append(soft_value(m[e], r["csi"], r["soft4"]))
                else:
                    soft.append((0, 0.0))
            cells.append(dict(count=r["count"], index=index, soft=soft, last=r["last_data"]))
            index += 1
            for u in (u_re, u_im):
                p, e = nearest(u, r["constel"], alpha)
                sig += p * p
                err += e * e
        if r["last_data"]:
            mers.append((r["count"], 160.0 * math.log10(sig / err) if err > 0 else float("inf"), sig, err))
    for c in cells:
        c["first"] = int(c["index"] == 0)
    return cells, mers


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cells", type=int, default=220)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    rows = make_cells(rng, args.cells)
    keys = ["count", "carrier", "kind", "first", "last", "constel", "alpha", "soft4", "mode", "x_re", "x_im", "csi",
            "pause", "last_data"]
    with open(args.out, "w") as f:
        f.write(f"{len(rows)}\n")
        for r in rows:
            f.write(" ".join(str(r[k]) for k in keys) + "\n")


if __name__ == "__main__":
    main()
