#!/usr/bin/env python3
"""Compare the equalizer outputs with float MRC and check the monitor stream."""
import sys

import numpy as np

from gen_eq import EQ_FRAC, EQ_MAX, CSI_MAX, reference


def read_stim(path):
    rows = []
    with open(path) as f:
        n = int(f.readline())
        for _ in range(n):
            v = [int(t) for t in f.readline().split()]
            rows.append(dict(count=v[0], carrier=v[1], kind=v[2], first=v[3], last=v[4], restart=v[5],
                             mode=v[6], y=np.array([v[7] + 1j * v[8], v[9] + 1j * v[10]]),
                             h=np.array([v[11] + 1j * v[12], v[13] + 1j * v[14]])))
    return rows


def read_table(path):
    with open(path) as f:
        return [[int(t) for t in line.split()] for line in f if line.strip()]


def main():
    stim, outs, mons, phase_split, summary = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4]), sys.argv[5]
    rows = read_stim(stim)
    ref = reference(rows)
    out = read_table(outs)
    mon = read_table(mons)
    fails = 0

    if len(out) != len(rows):
        print(f"FAIL: {len(out)} cells out, {len(rows)} in")
        return 1

    errs = []
    csi_errs = []
    for i, (r, (x, csi), o) in enumerate(zip(rows, ref, out)):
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
            if fails < 30:
                print(f"FAIL: cell {i} x=({xr},{xi}) ref=({er:.2f},{ei:.2f}) csi={c} ref={ec:.2f}")
            fails += 1
    errs = np.array(errs)
    csi_errs = np.array(csi_errs)
    print(f"cells {len(rows)}: x error max {errs.max():.3f} LSB, rms {np.sqrt(np.mean(errs ** 2)):.3f} LSB; "
          f"CSI error max {csi_errs.max():.3f}")
    if np.sqrt(np.mean(errs ** 2)) > 0.5:
        print("FAIL: x rms error above 0.5 LSB")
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
