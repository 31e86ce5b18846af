#!/usr/bin/env python3
"""Compare the chain's HP and LP packets with float MRC, the bit metrics and the deinterleaver."""
import sys

import numpy as np

from check_deint import read_packets
from gen_chain import make_symbols, reference
from gen_deint import make_tables


def main():
    prefix = sys.argv[1]
    seed = int(np.load(prefix + "chain_seed.npy")[0])
    rng = np.random.default_rng(seed)
    tables = make_tables(rng)
    symbols = make_symbols(rng)
    streams = reference(symbols, tables)
    hp, hp_tail = read_packets(prefix + "chain_hp.txt")
    lp, lp_tail = read_packets(prefix + "chain_lp.txt")
    fails = 0
    if hp_tail or lp_tail or len(hp) != len(symbols):
        print(f"FAIL: {len(hp)} HP packets for {len(symbols)} symbols, tails {hp_tail} {lp_tail}")
        return 1
    lp_index = 0
    total = exact = 0
    for s, (users, values), (want_hp, want_lp) in zip(symbols, hp, streams):
        pairs = [(values, want_hp)]
        if len(want_lp):
            pairs.append((lp[lp_index][1], want_lp))
            lp_index += 1
        if users != {s["count"]}:
            print(f"FAIL: symbol {s['count']} tuser {sorted(users)}")
            fails += 1
        for got, want in pairs:
            if len(got) != len(want):
                print(f"FAIL: symbol {s['count']}: {len(got)} values, {len(want)} expected")
                fails += 1
                continue
            diff = np.abs(got - want)
            total += len(want)
            exact += int(np.sum(diff == 0))
            if diff.max() > 1:
                print(f"FAIL: symbol {s['count']}: soft value off by {diff.max()} at {int(np.argmax(diff))}")
                fails += 1
    if lp_index != len(lp):
        print(f"FAIL: {len(lp)} LP packets, {lp_index} expected")
        fails += 1
    share = exact / max(total, 1)
    print(f"chain: {len(hp)} symbols, {total} soft values, {100 * share:.2f}% exact, the rest within one step")
    if share < 0.99:
        print("FAIL: fewer than 99% of soft values exact")
        fails += 1
    print("PASS" if fails == 0 else f"FAIL: {fails} errors")
    return 0 if fails == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
