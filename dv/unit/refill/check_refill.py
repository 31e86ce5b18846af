#!/usr/bin/env python3
"""Compare the refill unit's cells and rebuilt samples with the model's."""

import sys
from collections import defaultdict

import numpy as np


def rows(name):
    with open(name) as f:
        return [[int(v) for v in line.split()] for line in f if line.strip() and not line.startswith("#")]


def markers(name, tag):
    with open(name) as f:
        return [[int(v) for v in line.split()[1:]] for line in f if line.startswith("#" + tag + " ")]


def main():
    stim = sys.argv[1]
    got = rows(sys.argv[2])
    got_samples = rows(sys.argv[3])
    want = rows(stim + ".exp")
    want_samples = rows(stim + ".samples")
    resets = markers(sys.argv[2], "reset")
    latency = markers(sys.argv[2], "latency")
    offsets = {}
    order = []
    with open(stim + ".cells") as f:
        for line in f:
            if line.startswith("sym"):
                fields = line.split()
                offsets[int(fields[1])] = int(fields[5])
                order.append(int(fields[1]))
    # a symbol in flight at a reset may be cut short or missing, every other one must be whole
    cut = resets[0][1] if resets else None
    in_flight = set()
    if cut is not None:
        index = order.index(cut) if cut in order else -1
        in_flight = {cut} | ({order[index - 1]} if index > 0 else set())
    failures = []
    by_symbol = defaultdict(list)
    for g in got:
        by_symbol[g[0]].append(g)
    want_by_symbol = defaultdict(list)
    for w in want:
        want_by_symbol[w[0]].append(w)
    seen_order = [g[0] for i, g in enumerate(got) if i == 0 or got[i - 1][0] != g[0]]
    if len(seen_order) != len(set(seen_order)):
        failures.append("symbols interleave at the output")
    cells = 0
    for count in order:
        mine, theirs = by_symbol.get(count, []), want_by_symbol[count]
        if count in in_flight:
            theirs = theirs[:len(mine)]
        elif len(mine) != len(theirs):
            failures.append(f"symbol {count}: {len(mine)} cells out, {len(theirs)} expected")
            continue
        errors = worst = 0
        for i, (g, w) in enumerate(zip(mine, theirs)):
            if g[:8] != w[:8]:
                failures.append(f"symbol {count} cell {i}: header {g[:8]} where {w[:8]} was expected")
                break
            if g[16] != (w[0] & 0x3FF) or g[17] != offsets[w[0]]:
                failures.append(f"symbol {count} cell {i}: tag fields changed")
                break
            diff = np.abs(np.array(g[8:16]) - np.array(w[8:16]))
            if diff.max() > 0:
                errors += 1
                worst = max(worst, int(diff.max()))
        cells += len(mine)
        if errors:
            failures.append(f"symbol {count}: {errors} cells differ from the model, by up to {worst} LSB")

    # rebuilt samples, keyed by symbol, lane, slot and branch
    expect = {tuple(r[:4]): r[4:] for r in want_samples if r[0] not in in_flight}
    seen = {tuple(r[:4]): r[4:] for r in got_samples if r[0] not in in_flight}
    if len(seen) != sum(1 for r in got_samples if r[0] not in in_flight):
        failures.append("a rebuilt sample was reported twice")
    if set(expect) != set(seen):
        failures.append(f"{len(seen)} rebuilt samples, {len(expect)} expected, "
                        f"{len(set(expect) ^ set(seen))} keys differ")
    sample_errors = sum(1 for key in expect if key in seen and seen[key] != expect[key])
    if sample_errors:
        failures.append(f"{sample_errors} rebuilt samples differ from the model")

    # the TPS cells of the corrected symbols must include both signs, each against its reference bit
    tps = markers(stim + ".exp", "tps")
    if not any(plus and minus and against for _, plus, minus, against in tps):
        failures.append("no corrected symbol holds TPS cells of both signs against their reference bits")

    print(f"check_refill: {cells} cells in {len(by_symbol)} symbols, {len(got_samples)} rebuilt samples")
    for count, plus, minus, against in tps:
        print(f"  symbol {count}: TPS cells decided {plus} positive and {minus} negative, "
              f"{against} against their reference bit")
    for at, count in markers(sys.argv[2], "flush"):
        print(f"  queue emptied at cycle {at} ahead of symbol {count}")
    if cut is not None:
        print(f"  reset at cycle {resets[0][0]} while symbol {cut} was sent, "
              f"symbols {sorted(in_flight)} may be cut short")
    corrected = {r[0] for r in want_samples}
    for count, first_in, first_out, last_out in latency:
        kind = "corrected" if count in corrected else "through"
        print(f"  symbol {count} ({kind}): first cell out {first_out - first_in} cycles after the first in, "
              f"last {last_out - first_in}")
    for line in open(stim + ".exp"):
        if line.startswith("# "):
            print("  model" + line[1:].rstrip())
    if failures:
        for f in failures:
            print("FAIL " + f)
        sys.exit(1)
    print("PASS cells, order, tags and rebuilt samples match the model")


if __name__ == "__main__":
    main()
