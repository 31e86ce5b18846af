#!/usr/bin/env python3
"""Compare the refill unit's cells and rebuilt samples with the model's."""

import sys
from collections import defaultdict

import numpy as np


def rows(name):
    with open(name) as f:
        return [[int(v) for v in line.split()] for line in f if line.strip() and not line.startswith("#")]


def main():
    stim = sys.argv[1]
    got = rows(sys.argv[2])
    got_samples = rows(sys.argv[3])
    want = rows(stim + ".exp")
    want_samples = rows(stim + ".samples")
    offsets = {}
    with open(stim + ".cells") as f:
        for line in f:
            if line.startswith("sym"):
                fields = line.split()
                offsets[int(fields[1])] = int(fields[5])
    failures = []
    if len(got) != len(want):
        failures.append(f"{len(got)} cells out, {len(want)} expected")

    # order, tag and header of every cell, then the values
    value_errors = defaultdict(int)
    worst = defaultdict(int)
    for i, (g, w) in enumerate(zip(got, want)):
        if g[:8] != w[:8]:
            failures.append(f"cell {i}: header {g[:8]} where {w[:8]} was expected")
            break
        if g[16] != (w[0] & 0x3FF) or g[17] != offsets[w[0]]:
            failures.append(f"cell {i}: tag fields changed")
            break
        diff = np.abs(np.array(g[8:16]) - np.array(w[8:16]))
        if diff.max() > 0:
            value_errors[w[0]] += 1
            worst[w[0]] = max(worst[w[0]], int(diff.max()))
    for count, errors in sorted(value_errors.items()):
        failures.append(f"symbol {count}: {errors} cells differ from the model, by up to {worst[count]} LSB")

    # rebuilt samples, keyed by symbol, lane and slot
    expect = {(r[0], r[1], r[2]): r[3:] for r in want_samples}
    seen = {(r[0], r[1], r[2]): r[3:] for r in got_samples}
    if set(expect) != set(seen):
        failures.append(f"{len(seen)} rebuilt samples, {len(expect)} expected, "
                        f"{len(set(expect) ^ set(seen))} keys differ")
    sample_errors = sum(1 for key in expect if key in seen and seen[key] != expect[key])
    if sample_errors:
        failures.append(f"{sample_errors} rebuilt samples differ from the model")

    symbols = sorted({w[0] for w in want})
    print(f"check_refill: {len(got)} cells in {len(symbols)} symbols, {len(got_samples)} rebuilt samples")
    for line in open(stim + ".exp"):
        if line.startswith("#"):
            print("  model" + line[1:].rstrip())
    if failures:
        for f in failures:
            print("FAIL " + f)
        sys.exit(1)
    print("PASS cells, order, tags and rebuilt samples match the model")


if __name__ == "__main__":
    main()
