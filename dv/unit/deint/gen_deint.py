#!/usr/bin/env python3
"""Random permutations and symbols for the deinterleaver testbench, and its reference."""
import argparse

import numpy as np

CELLS = {0: 1512, 1: 6048}
BLOCK = 126
BITS = {0: 2, 1: 4, 2: 6}
PHASE_FREE, PHASE_STALL, PHASE_RANDOM, PHASE_HOLD, PHASE_RELEASE = 0, 1, 2, 3, 4
HOLD_MODES = (0, 0, 0, 1, 1)


def make_tables(rng):
    return {
        "h": {mode: rng.permutation(CELLS[mode]) for mode in (0, 1)},
        "bits": [rng.permutation(BLOCK) for _ in range(6)],
    }


def make_symbols(rng, count):
    symbols = []
    plan = []
    # Free-running ports first, every symbol must come out
    for k in range(6):
        plan.append(dict(phase=PHASE_FREE, mode=0 if k != 3 else 1))
    # A mode change while the FEC holds both ports: two 2K symbols fill the
    # buffer, the 2K and 8K symbols after them are dropped whole, and after the
    # release the first admitted 8K symbol must leave whole with the drop flag
    for mode in HOLD_MODES:
        plan.append(dict(phase=PHASE_HOLD, mode=mode))
    for k in range(2):
        plan.append(dict(phase=PHASE_RELEASE, mode=1))
    # FEC stalls, so the buffer fills and symbols are dropped
    for k in range(8):
        plan.append(dict(phase=PHASE_STALL, mode=0))
    # Random backpressure with every kind of fault
    random_start = len(plan)
    for k in range(count - len(plan)):
        plan.append(dict(phase=PHASE_RANDOM, mode=int(rng.random() < 0.15)))
    # A cut-short and a miscounted symbol while the ports run free, after each of
    # which the next symbol must still get its slot
    faults = {2: "truncated", 4: "short"}
    # Admitted with the drop flag of the short symbol before it, then refused
    # by the verdict at its last cell, which must hand that flag on
    faults[5] = "withdrawn"
    special = rng.permutation(np.arange(random_start, count - 1))
    faults[int(special[0])] = "short"
    faults[int(special[1])] = "long"
    faults[int(special[2])] = "config"
    faults[int(special[3])] = "truncated"
    faults[int(special[4])] = "nodeliver"
    faults[int(special[5])] = "overrun"
    faults[int(special[6])] = "nodeliver_gap"
    layouts = [(0, 0), (1, 0), (2, 0), (1, 2), (2, 3), (0, 1)]
    faults[int(special[7])] = "skip"
    faults[int(special[8])] = "refused"
    for k, p in enumerate(plan):
        mode = p["mode"]
        d = CELLS[mode]
        if k < len(layouts):
            constel, alpha = layouts[k]
        else:
            constel = int(rng.integers(3))
            alpha = int(rng.integers(4))
        fault = faults.get(k, "")
        data_cells = d
        sent = d
        send_last = True
        if fault == "short":
            sent = d - 3
        elif fault == "long":
            sent = d + 2
        elif fault == "config":
            data_cells = d + 1
            sent = d + 1
        elif fault == "truncated":
            sent = d // 2
            send_last = False
        bits = BITS[constel]
        soft = np.zeros((sent, 6), dtype=int)
        soft[:, :bits] = rng.integers(-7, 8, (sent, bits))
        symbols.append(dict(count=1000 + k, mode=mode, constel=constel, alpha=alpha,
                            odd=int(rng.integers(2)),
                            deliver=int(not fault.startswith("nodeliver")
                                        and fault not in ("refused", "withdrawn")),
                            refused={"refused": 1, "withdrawn": 2}.get(fault, 0),
                            overrun=int(fault == "overrun"), gap=int(fault == "nodeliver_gap"),
                            data_cells=data_cells, sent=sent, send_last=int(send_last), phase=p["phase"],
                            skip=int(fault == "skip"), fault=fault, soft=soft))
    return symbols


def valid_symbol(s):
    return (s["deliver"] and s["send_last"] and not s["skip"]
            and s["sent"] == s["data_cells"] == CELLS[s["mode"]])


def expected_streams(s, tables):
    """HP and LP soft-value sequences of one complete symbol."""
    d = CELLS[s["mode"]]
    h = tables["h"][s["mode"]]
    cells = s["soft"]
    out = np.zeros_like(cells)
    if s["odd"]:
        out[h] = cells
    else:
        out[:] = cells[h]
    final = np.zeros_like(out)
    for base in range(0, d, BLOCK):
        for e in range(6):
            final[base:base + BLOCK, e] = out[base + tables["bits"][e], e]
    bits = BITS[s["constel"]]
    hier = s["alpha"] != 0 and s["constel"] != 0
    if hier:
        hp = final[:, 0:2].reshape(-1)
        lp = final[:, 2:bits].reshape(-1)
    else:
        hp = final[:, 0:bits].reshape(-1)
        lp = np.zeros(0, dtype=int)
    return hp, lp


def write_files(prefix, tables, symbols):
    with open(prefix + "tables.txt", "w") as f:
        for mode in (0, 1):
            f.write(" ".join(str(v) for v in tables["h"][mode]) + "\n")
        f.write(" ".join(str(v) for e in range(6) for v in tables["bits"][e]) + "\n")
    with open(prefix + "symbols.txt", "w") as f:
        f.write(f"{len(symbols)}\n")
        for s in symbols:
            # The tag asks for delivery of a refused symbol, its verdict says no
            # at the first cell (refused 1) or from the middle on (refused 2)
            keys = ["count", "mode", "constel", "alpha", "odd", "deliver", "overrun", "gap", "data_cells",
                    "sent", "send_last", "phase", "skip", "refused"]
            row = dict(s, deliver=int(s["deliver"] or s["refused"] > 0))
            f.write(" ".join(str(row[k]) for k in keys) + "\n")
            for row in s["soft"]:
                f.write(" ".join(str(v) for v in row) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=40)
    parser.add_argument("--prefix", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    tables = make_tables(rng)
    symbols = make_symbols(rng, args.symbols)
    write_files(args.prefix, tables, symbols)
    np.save(args.prefix + "seed.npy", np.array([args.seed, args.symbols]))


if __name__ == "__main__":
    main()
