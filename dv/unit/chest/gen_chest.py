#!/usr/bin/env python3
"""Stimulus and expected channel estimates for the scv_chest unit test."""
import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "postsync"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from ofdm_model import CarrierMap, symbol_cells, multipath  # noqa: E402
from scv_model import fi_tables  # noqa: E402

CELL_MAX = 2047
TAPS = fi_tables.FI_TAPS
FRAC = fi_tables.COEFF_FRAC
SCENARIOS = {
    # delays in samples and gains per branch, the expected fi set for the
    # thresholds 80, 400 and 1600 samples that the testbench programs. The
    # thresholds count 8K samples, so a 2K spread of 40 compares as 160.
    # After the flush the window sits 100 samples later in the reference
    # frame; the measured figures must not change
    "echo": dict(delays=[0, 40], gains=([1.0, 0.6j], [0.7, -0.5]), fi_set=1, moved=100),
    "preecho": dict(delays=[-120, 0], gains=([0.316j, 1.0], [-0.316, 0.7]), fi_set=2),
    # Small build, 8K map of 16 carriers: one path, the impulse response only
    # has to run, its figures are not checked
    "small": dict(delays=[0], gains=([1.0], [0.8]), fi_set=None, mode="8k_small"),
    # Echo beyond a 1/32 guard: it reads as a late path, so the spread and
    # the centring are checked, and the window only has to hold the main path
    "long": dict(delays=[0, 110], gains=([1.0, 0.5], [0.8, -0.4j]), fi_set=None, guard=0),
    # Jumped symbols 12 and 16 keep the same pilot phase out twice in a row,
    # so symbol 16 would hold a pilot eight symbols old on a quarter of the
    # grid. Past the hold limit those carriers read zero.
    "jumped": dict(delays=[0, 40], gains=([1.0, 0.6j], [0.7, -0.5]), fi_set=1,
                   transient=(5, 12, 16), symbols=22),
}
HOLD_MAX = 7
EXPIRE_AGE = HOLD_MAX + 3
GUARD_1_4 = 3


def sat(x, limit=CELL_MAX):
    return np.clip(x, -limit - 1, limit)


def pilot_to_h(y, ref):
    h = np.floor((3 * y + 2) / 4)
    return -h if ref else h


def blend(older, newer, weight):
    return np.floor(((4 - weight) * older + weight * newer + 2) / 4)


class Store:
    """Pilot store of one branch pair, keyed by grid index."""

    def __init__(self, size):
        self.older_valid = np.zeros(size, dtype=bool)
        self.newer_valid = np.zeros(size, dtype=bool)
        self.older_time = np.zeros(size, dtype=int)
        self.newer_time = np.zeros(size, dtype=int)
        self.older = np.zeros((size, 2, 2))
        self.newer = np.zeros((size, 2, 2))

    def update(self, g, pilot, restart, time, h):
        expired = self.newer_valid[g] and (time - self.newer_time[g]) % 256 > EXPIRE_AGE
        if expired and not pilot:
            self.older_valid[g] = False
            self.newer_valid[g] = False
        if restart:
            self.older_valid[g] = False
            self.newer_valid[g] = pilot
            self.newer_time[g] = time
            self.newer[g] = h
        elif pilot:
            self.older_valid[g] = self.newer_valid[g]
            self.older_time[g] = self.newer_time[g]
            self.older[g] = self.newer[g]
            self.newer_valid[g] = True
            self.newer_time[g] = time
            self.newer[g] = h

    def interp(self, g, time):
        since = (time - self.older_time[g]) % 256
        span = (self.newer_time[g] - self.older_time[g]) % 256
        if self.older_valid[g] and self.newer_valid[g] and span == 4 and since <= 4:
            return blend(self.older[g], self.newer[g], since)
        since_newer = (time - self.newer_time[g] + 128) % 256 - 128
        if self.newer_valid[g] and abs(since_newer) <= HOLD_MAX:
            return self.newer[g].copy()
        return np.zeros((2, 2))


def rotate(value, turns):
    """Rotate (branch, re/im) values by a phase in turns, rounded to integers."""
    z = (value[:, 0] + 1j * value[:, 1]) * np.exp(2j * np.pi * turns)
    out = np.zeros_like(value)
    out[:, 0] = sat(np.floor(z.real + 0.5))
    out[:, 1] = sat(np.floor(z.imag + 0.5))
    return out


def frequency_interp(cells, grid_values, coeffs, fi_set, centre, fft_size):
    """h per cell from the grid values (G, branch, re/im) of one symbol.

    The grid is first turned so that a channel centred at `centre` samples
    sits at zero delay, and each estimate is turned back at its own carrier.
    Carrier k takes the window of grid carriers from w on and row k - 3w.
    """
    count = len(grid_values)
    grid_values = [rotate(v, 3 * g * centre / fft_size) for g, v in enumerate(grid_values)]
    grid_values += [np.zeros((2, 2))] * max(TAPS - count, 0)
    out = []
    for cell in cells:
        k = cell["carrier"]
        w = min(max(k // 3 - (TAPS // 2 - 1), 0), max(count - TAPS, 0))
        taps = np.array(grid_values[w:w + TAPS])
        c = coeffs[fi_set, k - 3 * w]
        acc = np.tensordot(c, taps, axes=(0, 0))
        h = sat(np.floor((acc + (1 << (FRAC - 1))) / (1 << FRAC)))
        out.append(rotate(h, -cell["carrier"] * centre / fft_size))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", choices=sorted(SCENARIOS), default="echo")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    scenario = SCENARIOS[args.scenario]
    map_mode = scenario.get("mode", "2k")
    cm = CarrierMap(map_mode)
    coeffs = np.array(fi_tables.FI_COEFF)
    kc = cm.carriers
    grid_index = np.cumsum(cm.grid) - 1
    grid_count = int(cm.grid.sum())
    delays = scenario["delays"]
    channels = [multipath(cm, delays, g) for g in scenario["gains"]]
    spread = max(delays) - min(delays)
    # Chest reads delays from -N/12 to +N/4, folding the rest
    guard = (1 << cm.log2) >> (5 - scenario.get("guard", GUARD_1_4))
    period = (1 << cm.log2) / 3
    late = (1 << cm.log2) / 4
    folded = [d - period if d >= late else (d + period if d < late - period else d) for d in delays]
    centre = (min(folded) + max(folded)) / 2
    auto_set = scenario["fi_set"]
    if map_mode.endswith("small"):
        shifts = [0] + [c for c in range(-cm.fft_size // 12, cm.fft_size // 4 + 1) if c != 0]
    else:
        shifts = [0, -1, 1]
    guard_code = scenario.get("guard", GUARD_1_4)

    # Symbol plan: flush before symbol 7, which restarts the store
    num_symbols = scenario.get("symbols", 13)
    plan = []
    for m in range(num_symbols):
        plan.append(dict(count=200 + m, restart=m in (0, 7), transient=m in scenario.get("transient", (5,)),
                         flush=(m == 7),
                         fi_auto=(m in (3, 8, 9)) and auto_set is not None, fi_set=(3 - m % 4),
                         win_offset=(scenario.get("moved", 0) if m >= 7 else 0)))

    store = Store(grid_count)
    held = []            # symbols in the delay, oldest first
    inputs, outputs, grids = [], [], []
    tps_state = np.ones(len(cm.tps_list))
    drift = 0.0
    for m, p in enumerate(plan):
        if p["flush"]:
            held = []
        sp_phase = p["count"] % 4
        tx = symbol_cells(cm, sp_phase, tps_state, rng)
        drift += 0.05
        y = np.zeros((kc, 2, 2))
        for b in range(2):
            v = 500.0 * tx * channels[b] * np.exp(1j * drift * (b + 1))
            v += rng.normal(0, 8, kc) + 1j * rng.normal(0, 8, kc)
            y[:, b, 0] = sat(np.round(v.real))
            y[:, b, 1] = sat(np.round(v.imag))
        cells = []
        for k in range(kc):
            cells.append(dict(carrier=k, kind=cm.kind(k, sp_phase), ref=int(cm.ref_bit[k]),
                              grid=int(cm.grid[k]), first=int(k == 0), last=int(k == kc - 1),
                              y=y[k]))
        inputs.append((p, sp_phase, cells))

        # Pilot store update by this symbol, then the output of the symbol 3 back
        restart = p["restart"]
        for cell in cells:
            if cell["grid"]:
                pilot = cell["kind"] == 1 and not p["transient"]
                h = pilot_to_h(cell["y"], cell["ref"])
                store.update(grid_index[cell["carrier"]], pilot, restart, p["count"] % 256, h)
        if restart:
            held = []
        if len(held) == 3:
            old_p, old_cells = held.pop(0)
            values = [store.interp(g, old_p["count"] % 256) for g in range(grid_count)]
            branch = old_p["count"] % 2
            grids.append((old_p["count"], [v[branch] for v in values]))
            fi_set = auto_set if old_p["fi_auto"] else old_p["fi_set"]
            # Until the first impulse response after a reset or a flush is
            # measured the channel is not centred and the automatic set is
            # set 3, so both variants are written. The
            # measured centre may sit one sample either side of the model's,
            # where leakage puts a neighbour bin of a path above the
            # threshold, and a narrow set then moves the estimate by several
            # LSB, so those two centres are written as well. The 6-carrier
            # grid of the small build smears one path over most of its
            # impulse response, so there every centre of the interval is
            # offered.
            plain = frequency_interp(old_cells, values, coeffs, 3 if old_p["fi_auto"] else fi_set, 0,
                                     cm.fft_size)
            centred = [frequency_interp(old_cells, values, coeffs, fi_set, centre + shift,
                                        cm.fft_size) for shift in shifts]
            for index, (cell, h) in enumerate(zip(old_cells, plain)):
                outputs.append((old_p["count"], m, cell, h, [v[index] for v in centred]))
        held.append((p, cells))

    with open(os.path.join(args.out, "cells_in.txt"), "w") as f:
        mode_bit = 1 if map_mode.startswith("8k") else 0
        # Four symbols leave before the flush
        f.write(f"{len(inputs)} {kc} {mode_bit} {guard_code} {4 * kc}\n")
        for p, sp_phase, cells in inputs:
            f.write(f"{p['count']} {sp_phase} {int(p['restart'])} {int(p['transient'])} "
                    f"{int(p['flush'])} {int(p['fi_auto'])} {p['fi_set']} {p['win_offset']}\n")
            for c in cells:
                yy = c["y"].astype(int)
                f.write(f"{c['carrier']} {c['kind']} {c['ref']} {c['grid']} {c['first']} {c['last']} "
                        f"{yy[0,0]} {yy[0,1]} {yy[1,0]} {yy[1,1]}\n")
    with open(os.path.join(args.out, "exp_out.txt"), "w") as f:
        f.write(f"{len(outputs)} {len(shifts)}\n")
        for count, during, c, h, variants in outputs:
            values = [c["y"], h] + variants
            f.write(f"{count} {200 + during} {c['carrier']} {c['kind']} {c['first']} {c['last']} "
                    + " ".join(str(int(v)) for v in np.concatenate([x.ravel() for x in values]))
                    + "\n")
    # Impulse-response input: the temporal grid of one branch, 32 times larger
    with open(os.path.join(args.out, "exp_grid.txt"), "w") as f:
        f.write(f"{len(grids)} {grid_count}\n")
        for count, values in grids:
            f.write(f"{count}\n")
            for v in values:
                f.write(f"{int(v[0]) * 32} {int(v[1]) * 32}\n")
    # Checks: spread (or -1), target and its tolerance, set (or -1), centring
    with open(os.path.join(args.out, "exp_cir.txt"), "w") as f:
        guard = (1 << cm.log2) >> (5 - guard_code)
        if args.scenario == "long":
            # Window on the path that opens the strongest guard-length span
            power = sum(np.abs(np.array(g)) ** 2 for g in scenario["gains"])
            energy = [power[(np.array(delays) >= a) & (np.array(delays) <= a + guard)].sum()
                      for a in delays]
            target = delays[int(np.argmax(energy))]
            f.write(f"{spread} {target} 4 -1 1\n")
        elif auto_set is None:
            f.write("-1 0 100000 -1 0\n")
        else:
            # Window start centred in the span where no path crosses a symbol edge
            target = int(np.floor(min(delays) - (guard - spread) / 2))
            f.write(f"{spread} {target} 4 {auto_set} 1\n")


if __name__ == "__main__":
    main()
