#!/usr/bin/env python3
"""Check the HP and LP packets against the NumPy deinterleaver."""
import sys

import numpy as np

from gen_deint import (CELLS, HOLD_MODES, PHASE_FREE, PHASE_HOLD, PHASE_RELEASE, expected_streams, make_symbols,
                       make_tables, valid_symbol)


def read_packets(path):
    packets = []
    values = []
    users = set()
    with open(path) as f:
        for line in f:
            data, user, last = (int(t) for t in line.split())
            lo, hi = data & 0xF, (data >> 4) & 0xF
            values += [lo - 16 if lo > 7 else lo, hi - 16 if hi > 7 else hi]
            users.add(user)
            if last:
                packets.append((users, np.array(values)))
                values = []
                users = set()
    return packets, len(values)


def main():
    prefix = sys.argv[1]
    seed, count = np.load(prefix + "seed.npy")
    rng = np.random.default_rng(int(seed))
    tables = make_tables(rng)
    symbols = make_symbols(rng, int(count))
    with open(prefix + "events.txt") as f:
        outbuf_drops, count_errors, delivered_pulses, table_errors = (int(t) for t in f.read().split())
    hp, hp_tail = read_packets(prefix + "hp.txt")
    lp, lp_tail = read_packets(prefix + "lp.txt")
    fails = 0

    def fail(msg):
        nonlocal fails
        fails += 1
        if fails <= 20:
            print("FAIL:", msg)

    if hp_tail or lp_tail:
        fail(f"beats after the last tlast: HP {hp_tail}, LP {lp_tail}")
    if table_errors:
        fail(f"{table_errors} table read-back mismatches")

    by_count = {s["count"]: s for s in symbols}
    order = [s["count"] for s in symbols]
    delivered = []
    lp_index = 0
    for users, values in hp:
        if len(users) != 1:
            fail(f"tuser changes inside a packet: {sorted(users)}")
            continue
        user = users.pop()
        sym_count, flag = user & 0xFFFF, user >> 16
        s = by_count.get(sym_count)
        if s is None:
            fail(f"packet for unknown symbol {sym_count}")
            continue
        if not valid_symbol(s):
            fail(f"symbol {sym_count} ({s['fault'] or 'bad'}) was delivered")
            continue
        want_hp, want_lp = expected_streams(s, tables)
        if len(values) != len(want_hp) or not np.array_equal(values, want_hp):
            bad = np.nonzero(values[:len(want_hp)] != want_hp[:len(values)])[0]
            fail(f"HP of symbol {sym_count}: {len(values)} values, {len(want_hp)} expected, "
                 f"first difference at {bad[0] if len(bad) else '-'}")
        if len(want_lp):
            if lp_index >= len(lp):
                fail(f"LP packet of symbol {sym_count} missing")
            else:
                lp_users, lp_values = lp[lp_index]
                lp_index += 1
                if lp_users != {user}:
                    fail(f"LP tuser {sorted(lp_users)} for symbol {sym_count}")
                if not np.array_equal(lp_values, want_lp):
                    fail(f"LP of symbol {sym_count} differs")
        delivered.append((sym_count, flag))
    if lp_index != len(lp):
        fail(f"{len(lp) - lp_index} LP packets without an HP packet")

    # Order, no duplicates, drop flags
    positions = [order.index(c) for c, _ in delivered]
    if positions != sorted(set(positions)):
        fail(f"symbols out of order or duplicated: {[c for c, _ in delivered]}")
    previous = -1
    for (sym_count, flag), pos in zip(delivered, positions):
        between = symbols[previous + 1:pos]
        s = symbols[pos]
        dropped = any(b["deliver"] or b["overrun"] or b["gap"] for b in between) or s["overrun"] or s["gap"]
        if bool(flag) != dropped:
            fail(f"symbol {sym_count}: drop flag {flag}, expected {int(dropped)}")
        previous = pos

    lost = [s for s in symbols if s["deliver"] and s["count"] not in {c for c, _ in delivered}]
    if outbuf_drops + count_errors != len(lost):
        fail(f"{outbuf_drops} output-buffer drops and {count_errors} count errors for {len(lost)} lost symbols")
    invalid = [s for s in symbols if s["deliver"] and not valid_symbol(s)]
    if count_errors > len(invalid):
        fail(f"{count_errors} count errors for {len(invalid)} malformed symbols")
    free_lost = [s["count"] for s in lost if s["phase"] == PHASE_FREE and valid_symbol(s)]
    if free_lost:
        fail(f"symbols {free_lost} lost with free-running ports")
    # Mode change under a full buffer: the first two held 2K symbols leave, the
    # rest of the hold is dropped, and an 8K symbol after the release leaves
    held = [s["count"] for s in symbols if s["phase"] == PHASE_HOLD]
    released = [s["count"] for s in symbols if s["phase"] == PHASE_RELEASE]
    out = {c for c, _ in delivered}
    if len(held) == len(HOLD_MODES):
        kept = [c for c in held if c in out]
        if kept != held[:2]:
            fail(f"held symbols {held}: {kept} delivered, {held[:2]} expected")
        if not any(c in out for c in released):
            fail(f"no 8K symbol of {released} delivered after the hold")
    if outbuf_drops == 0:
        fail("the stalled ports never caused a drop")
    if delivered_pulses != len(delivered):
        fail(f"{delivered_pulses} sym_delivered pulses for {len(delivered)} packets")
    print(f"{len(symbols)} symbols: {len(delivered)} delivered, {outbuf_drops} output-buffer drops, "
          f"{count_errors} count errors, {len(invalid)} malformed, {len(lp)} LP packets")
    print("PASS" if fails == 0 else f"FAIL: {fails} errors")
    return 0 if fails == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
