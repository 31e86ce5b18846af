#!/usr/bin/env python3
"""Compare demapper soft cells and MER results with the NumPy bit metrics."""
import sys

from gen_demap import reference

KEYS = ["count", "carrier", "kind", "first", "last", "constel", "alpha", "soft4", "mode", "x_re", "x_im", "csi",
        "pause", "last_data"]
TIE_MARGIN = 0.05
MER_TOLERANCE = 2


def main():
    stim, cells_path, mer_path = sys.argv[1:4]
    with open(stim) as f:
        n = int(f.readline())
        rows = [dict(zip(KEYS, (int(t) for t in f.readline().split()))) for _ in range(n)]
    ref_cells, ref_mers = reference(rows)
    with open(cells_path) as f:
        out = [[int(t) for t in line.split()] for line in f if line.strip()]
    with open(mer_path) as f:
        mers = [[int(t) for t in line.split()] for line in f if line.strip()]
    fails = 0
    ties = 0
    if len(out) != len(ref_cells):
        print(f"FAIL: {len(out)} soft cells out, {len(ref_cells)} expected")
        fails += 1
    for k, (o, r) in enumerate(zip(out, ref_cells)):
        count, index, first, last = o[:4]
        soft = o[4:10]
        if (count, index, first, last) != (r["count"], r["index"], r["first"], r["last"]):
            if fails < 20:
                print(f"FAIL: cell {k} header {o[:4]} expected {(r['count'], r['index'], r['first'], r['last'])}")
            fails += 1
            continue
        for e in range(6):
            want, raw = r["soft"][e]
            if soft[e] == want:
                continue
            near_tie = abs(abs(raw) - (int(abs(raw)) + 0.5)) < TIE_MARGIN
            if near_tie and abs(soft[e] - want) == 1:
                ties += 1
                continue
            if fails < 20:
                print(f"FAIL: cell {k} (symbol {count}, index {index}) bit {e}: {soft[e]}, expected {want} ({raw:.3f})")
            fails += 1
    if len(mers) != len(ref_mers):
        print(f"FAIL: {len(mers)} MER results, {len(ref_mers)} expected")
        fails += 1
    worst = 0.0
    for m, r in zip(mers, ref_mers):
        count, mer_db = m[0], m[1]
        want = min(65535, max(0, round(r[1]))) if r[1] != float("inf") else 65535
        worst = max(worst, abs(mer_db - want))
        if count != r[0] or abs(mer_db - want) > MER_TOLERANCE:
            print(f"FAIL: MER of symbol {count}: {mer_db / 16:.3f} dB, expected {r[1] / 16:.3f} dB (symbol {r[0]})")
            fails += 1
    print(f"{len(out)} soft cells, {ties} rounding ties within {TIE_MARGIN}, {len(mers)} MER results, "
          f"worst MER error {worst / 16:.3f} dB")
    print("PASS" if fails == 0 else f"FAIL: {fails} errors")
    return 0 if fails == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
