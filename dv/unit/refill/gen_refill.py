#!/usr/bin/env python3
"""Stimulus and expected cells for the refill unit test."""

import argparse

import numpy as np

import refill_model as rm

CARRIERS = {0: 1705, 1: 6817}
LOG2N = {0: 11, 1: 13}
POS_FRAC = 64
REFILL_MAX = 64
RUN_SPAN = 64 * POS_FRAC

# count, mode, constel, alpha field, window offset, zero IF, runs, list kind
#   runs: instants of each run as (branch 0 only, branch 1 only, both branches)
#   list kind: "list" normal, "none" no list sent, "flag" overflow flag on the last record
PLAN = [
    (100, 0, 1, 0, 0, 1, [], "list"),
    (101, 0, 1, 0, 0, 1, [(1, 0, 0)], "list"),
    (102, 0, 1, 0, -3, 1, [(0, 0, 64)], "list"),
    (103, 0, 2, 2, 5, 0, [(6, 4, 22), (3, 5, 20)], "list"),
    (104, 0, 0, 0, 0, 1, [(3, 10, 25), (0, 5, 22)], "list"),
    (105, 0, 1, 0, 0, 1, [(2, 0, 3)], "flag"),
    (107, 0, 1, 3, 0, 0, [(7, 2, 0)], "list"),
    (108, 0, 1, 0, 0, 1, [(4, 4, 0)], "none"),
    (109, 1, 1, 0, 2, 1, [(4, 4, 24), (2, 6, 24)], "list"),
    (110, 0, 1, 0, 0, 1, [], "list"),
    (111, 1, 2, 0, -7, 0, [(12, 3, 1)], "list"),
    (112, 0, 1, 0, 0, 1, [], "list"),
    (113, 0, 1, 0, 1, 1, [(0, 1, 23), (1, 0, 24)], "list"),
    (114, 0, 1, 0, 0, 1, [(3, 2, 20)], "list"),
]
STALE = 106  # a list whose symbol never reaches the unit


def carrier_map(K, count, rng):
    kind = np.zeros(K, dtype=int)
    phase = count % 4
    kind[(np.arange(K) % 12) == 3 * phase] = rm.KIND_SP
    cp = rng.choice(K, size=max(K // 40, 2), replace=False)
    kind[cp] = np.where(kind[cp] == rm.KIND_SP, rm.KIND_SP, rm.KIND_CP)
    free = np.nonzero(kind == rm.KIND_DATA)[0]
    kind[rng.choice(free, size=max(K // 100, 1), replace=False)] = rm.KIND_TPS
    ref_bit = rng.integers(0, 2, K)
    return kind, ref_bit


def points(constel, alpha_field, size, rng):
    a = rm.alpha_value(constel, alpha_field)
    top = {0: 1, 1: 2, 2: 4}[constel]
    levels = a + 2 * rng.integers(0, top, (2, size))
    signs = np.where(rng.integers(0, 2, (2, size)) == 1, -1, 1)
    k = np.sqrt(rm.POWER[(constel, a)])
    return (signs[0] * levels[0] + 1j * signs[1] * levels[1]) / k


def symbol(entry, rng):
    count, mode, constel, alpha, offset, zero_if, runs, list_kind = entry
    K = CARRIERS[mode]
    N = 1 << LOG2N[mode]
    kind, ref_bit = carrier_map(K, count, rng)
    X = points(constel, alpha, K, rng)
    X = np.where((kind == rm.KIND_SP) | (kind == rm.KIND_CP), np.where(ref_bit == 1, -4 / 3, 4 / 3), X)
    tps = np.where(rng.integers(0, 2, K) == 1, -1.0, 1.0)
    X = np.where(kind == rm.KIND_TPS, tps, X)
    # two-path channel per branch near 450 LSB
    k = np.arange(K) - (K - 1) // 2
    H = np.empty((2, K), dtype=complex)
    for b in range(2):
        g = rng.standard_normal(2) + 1j * rng.standard_normal(2)
        g *= 450 / np.sqrt(np.sum(np.abs(g) ** 2))
        H[b] = g[0] + g[1] * np.exp(-2j * np.pi * k * rng.uniform(0, N / 8) / N)
    Hq = np.round(H)
    clean = Hq * X[None, :] + 12 * (rng.standard_normal((2, K)) + 1j * rng.standard_normal((2, K)))
    # runs at separate places in the window, positions distinct across the list
    records = []
    corners = rng.choice(np.arange(N * POS_FRAC // RUN_SPAN - 1), size=len(runs), replace=False)
    for corner, (only0, only1, both) in zip(sorted(corners), runs):
        size = only0 + only1 + both
        pos = corner * RUN_SPAN + np.sort(rng.choice(RUN_SPAN, size=size, replace=False))
        masks = rng.permutation([3] * both + [1] * only0 + [2] * only1)
        phi = rng.integers(0, 1 << 16, size)
        records += [(int(p), int(f), int(m)) for p, f, m in zip(pos, phi, masks)]
    lost = np.zeros((2, K), dtype=complex)
    for b in range(2):
        mine = [(p, f) for p, f, m in records if m >> b & 1]
        if not mine:
            continue
        pos = np.array([p for p, _ in mine])
        phi = np.array([f for _, f in mine])
        # what zeroing these instants takes out of each cell, in the window's own frame
        t = (pos / POS_FRAC)[:, None] + offset
        x = (clean[b][None, :] * np.exp(2j * np.pi * k[None, :] * t / N)).sum(axis=1) / N
        if not zero_if:
            x = x + np.conj(x) * np.exp(-2j * np.pi * 2 * phi / 65536.0)
        lost[b] = (0.5 * x[:, None] * np.exp(-2j * np.pi * k[None, :] * t / N)).sum(axis=0)
    Y = np.round(clean - lost)
    Y = np.clip(Y.real, -2048, 2047) + 1j * np.clip(Y.imag, -2048, 2047)
    return {"entry": entry, "K": K, "kind": kind, "ref_bit": ref_bit, "Y": Y, "H": Hq, "clean": clean,
            "records": records}


def expected(sym, flushed=()):
    count, mode, constel, alpha, offset, zero_if, runs, list_kind = sym["entry"]
    records = sym["records"]
    corrected = list_kind == "list" and 0 < len(records) <= REFILL_MAX and count not in flushed
    if not corrected:
        return sym["Y"], None
    # the ramp rolls every instant back by the window offset, carrier order starts at 0
    return rm.refill(sym["Y"], sym["H"], sym["kind"], sym["ref_bit"], constel, alpha, LOG2N[mode], records,
                     tau=offset * 1024, zero_if=bool(zero_if))


def list_rows(sym):
    count, list_kind = sym["entry"][0], sym["entry"][7]
    if list_kind == "none":
        return []
    rows = [[count, 1, m, p, f, 0, 0] for p, f, m in sym["records"]]
    overflow = 1 if list_kind == "flag" else 0
    if not rows:
        rows.append([count, 0, 0, 0, 0, 0, 0])
    rows[-1][5] = overflow
    rows[-1][6] = 1
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--flush-at", type=int, default=None,
                        help="empty the queue before this symbol, whose list is then lost, and send the later "
                             "lists again")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    syms = [symbol(entry, rng) for entry in PLAN]
    flushed = () if args.flush_at is None else (args.flush_at,)
    with open(args.out + ".rec", "w") as f:
        for sym in syms:
            if sym["entry"][0] == 107:
                f.write(f"rec {STALE} 1 1 1234 0 0 0\nrec {STALE} 0 0 0 0 0 1\n")
            for row in list_rows(sym):
                f.write("rec " + " ".join(str(v) for v in row) + "\n")
        if args.flush_at is not None:
            f.write(f"flush {args.flush_at} 0 0 0 0 0 0\n")
            for sym in syms:
                if sym["entry"][0] > args.flush_at:
                    for row in list_rows(sym):
                        f.write("rec " + " ".join(str(v) for v in row) + "\n")
    with open(args.out + ".cells", "w") as f, open(args.out + ".exp", "w") as e, \
            open(args.out + ".samples", "w") as s_out:
        for sym in syms:
            count, mode, constel, alpha, offset, zero_if, runs, list_kind = sym["entry"]
            K = sym["K"]
            last_data = np.nonzero(sym["kind"] == rm.KIND_DATA)[0][-1]
            f.write(f"sym {count} {mode} {constel} {alpha} {offset} {zero_if} {K}\n")
            out, samples = expected(sym, flushed)
            for k in range(K):
                head = f"{k} {sym['kind'][k]} {sym['ref_bit'][k]} {int(k % 3 == 0)} {int(k == 0)} {int(k == K - 1)} " \
                       f"{int(k == last_data)}"
                y = sym["Y"][:, k]
                h = sym["H"][:, k]
                f.write(f"{head} {int(y[0].real)} {int(y[0].imag)} {int(y[1].real)} {int(y[1].imag)} "
                        f"{int(h[0].real)} {int(h[0].imag)} {int(h[1].real)} {int(h[1].imag)}\n")
                o = out[:, k]
                e.write(f"{count} {head} {int(o[0].real)} {int(o[0].imag)} {int(o[1].real)} {int(o[1].imag)} "
                        f"{int(h[0].real)} {int(h[0].imag)} {int(h[1].real)} {int(h[1].imag)}\n")
            if samples is not None:
                # records go to the lanes in list order, one slot each
                for (index, b), value in sorted(samples.items()):
                    s_out.write(f"{count} {index % 3} {index // 3} {b} {int(value.real)} {int(value.imag)}\n")
                # TPS cells of a corrected symbol, by decided sign and against their reference bit
                xr, _ = rm.decide(sym["Y"], sym["H"], sym["kind"], sym["ref_bit"], constel, alpha)
                tps = sym["kind"] == rm.KIND_TPS
                plus, minus = int(np.sum(tps & (xr > 0))), int(np.sum(tps & (xr < 0)))
                against = int(np.sum(tps & ((xr < 0) != (sym["ref_bit"] == 1))))
                e.write(f"#tps {count} {plus} {minus} {against}\n")
        # reference figures for the report: cell error against the clean cells
        for sym in syms:
            out, _ = expected(sym, flushed)
            before = np.mean(np.abs(sym["Y"] - sym["clean"]) ** 2)
            after = np.mean(np.abs(out - sym["clean"]) ** 2)
            e.write(f"# symbol {sym['entry'][0]} ({len(sym['records'])} records) error before "
                    f"{10 * np.log10(before):.1f} dB after {10 * np.log10(after):.1f} dB (LSB^2)\n")


if __name__ == "__main__":
    main()
