#!/usr/bin/env python3
"""Compare the equalizer outputs with the NumPy model of noise-weighted MRC and check the monitor stream."""
import sys

import numpy as np

from gen_eq import EQ_FRAC, EQ_MAX, CSI_MAX, KIND_DATA, reference

# Cells whose model state may differ because an earlier decision sat on a boundary
MISMATCH_SHARE = 0.01
# Down-weighting of the interfered branch against plain MRC on the hit carriers
HIT_GAIN_DB = 3.0
# Lowest CSI of a clean carrier beside a faded branch, against the symbol's
# mean. The flat channel varies by a few percent, so a carrier below this has
# been weighed down by about 0.7 log2 units or more.
FADED_CSI_SHARE = 0.6


def read_stim(path):
    rows = []
    with open(path) as f:
        n = int(f.readline())
        for _ in range(n):
            v = [int(t) for t in f.readline().split()]
            rows.append(dict(count=v[0], carrier=v[1], kind=v[2], first=v[3], last=v[4], restart=v[5],
                             mode=v[6], y=np.array([v[7] + 1j * v[8], v[9] + 1j * v[10]]),
                             h=np.array([v[11] + 1j * v[12], v[13] + 1j * v[14]]),
                             constel=v[15], alpha=v[16], ref=v[17], hit=v[18], blank=v[19],
                             x=(v[20] + 1j * v[21]) / 4096))
    return rows


def read_table(path):
    with open(path) as f:
        return [[int(t) for t in line.split()] for line in f if line.strip()]


def main():
    args = [a for a in sys.argv[1:] if not a.startswith("--")]
    stim, outs, mons, phase_split, summary, fires = args[0], args[1], args[2], int(args[3]), args[4], args[5]
    noise_shift = int(args[6]) if len(args) > 6 else 3
    # The gain on the interfered carriers is its own test, unit-eq-cw, and so is
    # their CSI, unit-eq-hit-csi
    weighting = "--weighting" in sys.argv
    hit_csi_check = "--hit-csi" in sys.argv
    faded = "--faded" in sys.argv
    small = "--small" in sys.argv
    rows = read_stim(stim)
    out = read_table(outs)
    mon = read_table(mons)
    fails = 0

    if len(out) != len(rows):
        print(f"FAIL: {len(out)} cells out, {len(rows)} in")
        return 1
    fire = [row[0] for row in read_table(fires)]
    if len(fire) != len(rows):
        print(f"FAIL: {len(fire)} cells accepted, {len(rows)} in")
        return 1
    ref = reference(rows, noise_shift, fire, small)

    errs = []
    csi_errs = []
    bad = 0
    for i, (r, (x, csi, _), o) in enumerate(zip(rows, ref, out)):
        count, carrier, first, last, xr, xi, c = o
        if (count, carrier, first, last) != (r["count"], r["carrier"], r["first"], r["last"]):
            print(f"FAIL: cell {i} header {o[:4]} expected {(r['count'], r['carrier'], r['first'], r['last'])}")
            fails += 1
            continue
        xq = x * (1 << EQ_FRAC)
        er, ei = np.clip(xq.real, -EQ_MAX, EQ_MAX), np.clip(xq.imag, -EQ_MAX, EQ_MAX)
        errs.append(max(abs(xr - er), abs(xi - ei)))
        ec = min(CSI_MAX, csi)
        csi_errs.append(abs(c - ec))
        if errs[-1] > 1.0 or csi_errs[-1] > 1.0:
            if bad < 20:
                print(f"cell {i} (count {count} carrier {carrier}) x=({xr},{xi}) ref=({er:.2f},{ei:.2f}) "
                      f"csi={c} ref={ec:.2f}")
            bad += 1
    errs = np.array(errs)
    csi_errs = np.array(csi_errs)
    print(f"cells {len(rows)}: x error max {errs.max():.3f} LSB, rms {np.sqrt(np.mean(errs ** 2)):.3f} LSB; "
          f"CSI error max {csi_errs.max():.3f}; {bad} cells off by more than 1")
    if bad > MISMATCH_SHARE * len(rows):
        print(f"FAIL: {bad} cells off the model, limit {MISMATCH_SHARE:.0%}")
        fails += 1
    if np.sqrt(np.mean(errs ** 2)) > 0.5:
        print("FAIL: x rms error above 0.5 LSB")
        fails += 1

    # Interfered carriers of the last symbols: the RTL cells against plain MRC
    counts = sorted({r["count"] for r in rows})
    late = set(counts[-3:])
    # Cells that lost branch 1 have nothing to weight against and are left out
    sel = [i for i, r in enumerate(rows)
           if r["count"] in late and r["hit"] and r["kind"] == KIND_DATA and abs(r["h"][1]) > 0]
    if sel:
        sent = np.array([rows[i]["x"] for i in sel])
        rtl = np.array([complex(out[i][4], out[i][5]) / (1 << EQ_FRAC) for i in sel])
        plain = []
        for i in sel:
            h, y = rows[i]["h"], rows[i]["y"]
            den = np.sum(np.abs(h) ** 2)
            plain.append(0j if den == 0 else np.sum(np.conj(h) * y) / den)
        plain = np.array(plain)
        mer = lambda v: 10 * np.log10(np.sum(np.abs(sent) ** 2) / np.sum(np.abs(v - sent) ** 2))
        hit_csi = np.mean([out[i][6] for i in sel])
        clean = [i for i, r in enumerate(rows) if r["count"] in late and not r["hit"] and r["kind"] == KIND_DATA]
        clean_csi = np.mean([out[i][6] for i in clean])
        print(f"hit carriers, last symbols: MER {mer(rtl):.2f} dB against {mer(plain):.2f} dB for plain MRC, "
              f"mean CSI {hit_csi:.1f} against {clean_csi:.1f} on clean carriers")
        if weighting and mer(rtl) < mer(plain) + HIT_GAIN_DB:
            print(f"FAIL: weighting gains less than {HIT_GAIN_DB} dB on the interfered carriers")
            fails += 1
        if hit_csi_check and hit_csi >= 0.5 * clean_csi:
            print("FAIL: CSI of the interfered carriers did not fall below half of the clean ones")
            fails += 1

    # Beside a faded branch every carrier is clean. In every symbol weighed by
    # states, from the single measurements of a fresh start on, none may be
    # weighed down below FADED_CSI_SHARE of the symbol's mean CSI.
    if faded:
        fresh = {}
        for i, r in enumerate(rows):
            if r["first"]:
                fresh[r["count"]] = i == 0 or bool(r["restart"]) or bool(rows[i - 1]["restart"])
        weighed = [c for c in counts if not fresh[c]]
        low = 0
        for c in weighed:
            csi = np.array([out[i][6] for i, r in enumerate(rows) if r["count"] == c and r["kind"] == KIND_DATA])
            below = int(np.sum(csi < FADED_CSI_SHARE * csi.mean()))
            low += below
            print(f"symbol {c}: mean CSI {csi.mean():.1f}, lowest {csi.min()}, "
                  f"{below} cells below {FADED_CSI_SHARE:.0%} of the mean")
        if not weighed or low:
            print(f"FAIL: {low} clean cells weighed down beside the faded branch in {len(weighed)} symbols")
            fails += 1

    # Monitor beats are the cells in order with holes, each hole flagged on the next beat
    index = {(o[0], o[1]): k for k, o in enumerate(out)}
    expect_next = 0
    holes = 0
    for m in mon:
        count, carrier, gap, kind, last, xr, xi, c = m
        k = index.get((count, carrier))
        if k is None or k < expect_next:
            print(f"FAIL: monitor beat {m} out of order")
            fails += 1
            break
        o = out[k]
        if (xr, xi, c, last, kind) != (o[4], o[5], o[6], o[3], rows[k]["kind"]):
            print(f"FAIL: monitor beat {m} differs from cell {o}")
            fails += 1
        hole = k > expect_next
        holes += hole
        if bool(gap) != hole:
            print(f"FAIL: monitor gap flag {gap} at cell {k}, expected {int(hole)}")
            fails += 1
        expect_next = k + 1
    dropped = len(out) - len(mon)
    with open(summary) as f:
        pulses = int(f.read().split()[2])
    if pulses != dropped:
        print(f"FAIL: {pulses} mon_drop pulses for {dropped} dropped cells")
        fails += 1
    print(f"monitor: {len(mon)} beats, {dropped} dropped, {holes} gaps flagged")
    # The first phase keeps the monitor sink always ready, so nothing may drop there
    early = [m for m in mon if index[(m[0], m[1])] < phase_split]
    if len(early) != phase_split:
        print(f"FAIL: {phase_split - len(early)} monitor cells dropped with an always-ready sink")
        fails += 1
    if dropped == 0:
        print("FAIL: the stalled phase never dropped a monitor cell")
        fails += 1
    print("PASS" if fails == 0 else f"FAIL: {fails} errors")
    return 0 if fails == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
