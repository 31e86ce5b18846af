"""Per-symbol trace of a finished run against the model: python3 -m scv_model.trace --dir DIR."""

import argparse
import os
import sys
import tempfile

import numpy as np

from .check import Checker, occurrences

# CPE units of postsync: 2^-16 turn
CPE_UNIT = 2.0 ** 16
JUMP_BASE = 256
JUMP_FACTOR = 3
JUMP_MEAN_START = 512


def to_units(radians):
    return np.round(np.asarray(radians) / (2 * np.pi) * CPE_UNIT).astype(np.int64)


def wrap_units(value):
    return (value + 32768) % 65536 - 32768


def jump_rule(cpe, restarts):
    """The jump flag of the interface specification applied to a CPE sequence.

    A symbol jumps when its CPE differs from the previous one's by more than
    JUMP_BASE plus JUMP_FACTOR times the running mean of such differences.
    The mean starts at JUMP_MEAN_START after each restart and moves by a
    quarter of the way to each new difference, or to the limit for a jumped
    symbol. Returns the difference, the limit and the flag per symbol.
    """
    S = len(cpe)
    difference = np.zeros(S, dtype=np.int64)
    limit = np.zeros(S, dtype=np.int64)
    flag = np.zeros(S, dtype=bool)
    mean = JUMP_MEAN_START
    for s in range(S):
        if s in restarts or s == 0:
            mean = JUMP_MEAN_START
            continue
        difference[s] = abs(wrap_units(cpe[s] - cpe[s - 1]))
        limit[s] = JUMP_BASE + JUMP_FACTOR * mean
        flag[s] = difference[s] > limit[s]
        mean += ((limit[s] if flag[s] else difference[s]) - mean) // 4
    return difference, limit, flag


def path_powers(result, s, delays, lead, N):
    """Power of each path of each branch in the model's channel estimate of symbol s.

    In dB against the branch's mean channel power. The paths sit lead samples
    after the start of the model's centred window.
    """
    H = result.H[:, s]
    K = H.shape[1]
    k = np.arange(K) - (K - 1) / 2
    out = np.zeros((H.shape[0], len(delays)))
    for b in range(H.shape[0]):
        total = max(np.mean(np.abs(H[b]) ** 2), 1e-30)
        for i, tau in enumerate(delays):
            # a matched sum over the band picks one path out of the others
            value = np.sum(H[b] * np.exp(2j * np.pi * k * (tau + lead) / N)) / K
            out[b, i] = 10 * np.log10(max(abs(value) ** 2 / total, 1e-12))
    return out


def sequencer_events(folder):
    """Sequencer state changes printed by the testbench: (ps, state, locked)."""
    events = []
    path = os.path.join(folder, "sim.log")
    if not os.path.exists(path):
        return events
    with open(path) as handle:
        for line in handle:
            if "sequencer state" in line:
                words = line.replace(",", "").split()
                events.append((int(words[0]), int(words[3]), int(words[5])))
    return events


class CutChecker(Checker):
    """A checker that also reads a run the testbench stopped early.

    The ADC log is padded to the case length with silence at the last tuner
    words, so the model's symbols near the stop mean little there, and a
    missing register file reads as empty. The run folder is left as it is.
    """

    def path(self, name):
        path = super().path(name)
        if name == "regs.txt" and not os.path.exists(path):
            self.empty = tempfile.NamedTemporaryFile(prefix="regs", suffix=".txt")
            return self.empty.name
        return path

    def load(self):
        super().load()
        samples = self.model.run["samples"]
        if len(self.driven) < samples:
            pad = np.zeros((samples - len(self.driven), 7), dtype=self.driven.dtype)
            pad[:, 4:] = self.driven[-1, 4:]
            self.driven = np.vstack([self.driven, pad])


def probe_events(folder):
    """Events of probe.txt (a PROBE=1 build) by kind, each as (ps, fields)."""
    events = {}
    path = os.path.join(folder, "probe.txt")
    if not os.path.exists(path):
        return events
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) >= 2:
                values = [int(w) for w in words[2:] if w.lstrip("-").isdigit()]
                events.setdefault(words[0], []).append((int(words[1]), values))
    return events


def signed16(value):
    """Slope and CPE are 16-bit fields, and the log may carry bits above them."""
    return ((int(value) & 0xFFFF) ^ 0x8000) - 0x8000


def print_probe(events, to_tx):
    """One line per symbol count seen by postsync, with the sequencer's view of it."""
    if not events:
        return
    windows = {v[0]: v[1:] for _, v in events.get("B", [])}
    verdicts = {v[0]: v[1:] for _, v in events.get("V", [])}
    # the final read at the deinterleaver, after the result of its symbol
    reads = events.get("D", [])

    def final_read(at, count):
        later = [v[1] for t, v in reads if t > at and v[0] in (count, count % 16)]
        return later[0] if later else "-"
    print("  count  sent  win_start  offset  jumped slope_ok  slope    cpe  cp_metric  cp_ref  "
          "good pilots jumped entry entered after_bad first  read")
    for at, v in events.get("R", []):
        count = v[0]
        window = windows.get(count, [0, 0, 0])
        window = [window[0], signed16(window[1])] + window[2:]
        verdict = verdicts.get(count)
        tx = to_tx(count)
        verdict_text = " ".join(f"{x:5d}" for x in verdict) if verdict else "  -"
        print(f"  {count:5d}  {tx if tx is not None else -1:4d}  {window[0]:9d} {window[1]:7d}  {v[1]:6d} "
              f"{v[2]:8d} {signed16(v[3]):6d} {signed16(v[4]):6d} {v[5]:10d} {v[6]:7d}  {verdict_text}  {final_read(at, count)}")
    for at, v in events.get("M", []):
        print(f"  move at {at / 1e6:10.3f} us: {v[0]:+d} samples, target {v[1]:+d}, committed {v[2]:+d}")
    for at, v in events.get("X", []):
        print(f"  window veto at {at / 1e6:10.3f} us, verdict slot {v[0]}")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="scv_model.trace")
    parser.add_argument("--dir", required=True)
    args = parser.parse_args(argv)
    checker = CutChecker(args.dir)
    report = checker.run()
    report.print(args.dir)
    model = checker.model

    hp_counts = {}
    for occ in occurrences(checker.hp, 0, 2):
        tx, _ = checker.align_soft(occ, 0)
        if tx is not None:
            hp_counts[tx] = int(occ[0, 0])
    mon_counts = {tx: int(occ[0, 0]) for occ, tx in checker.mon_aligned}
    mon_all = [int(occ[0, 0]) for occ in checker.mon_occs]
    print(f"monitor counts: {mon_all}")
    print(f"HP counts: {sorted(hp_counts.values())}")
    for at, state, locked in sequencer_events(args.dir):
        print(f"  {at / 1e6:10.3f} us  state {state}  locked {locked}")

    offsets = sorted({(int(occ[0, 0]) - tx) % 65536 for occ, tx in checker.mon_aligned})

    def to_tx(count):
        return (count - offsets[0]) % 65536 if offsets else None

    print_probe(probe_events(args.dir), to_tx)

    delays = model.genie["path_delays"]
    print("  sent  mon  hp   window  model CPE   diff  limit jump  centre  spread set  MER model  "
          "path dB (b0 | b1)")
    for index, seg in enumerate(model.segments):
        result = model.results[index]
        Y = model.receiver.segment_spectra(index, model.offsets[index])
        cmap = model.tables.maps[seg.mode]
        pilots = Y[:, :, cmap.cp]
        product = np.zeros(seg.symbols, dtype=complex)
        product[1:] = np.sum(pilots[:, 1:] * np.conj(pilots[:, :-1]), axis=(0, 2))
        cpe = to_units(np.angle(product))
        restarts = {s for s in range(seg.symbols)
                    if (sum(m.symbols for m in model.segments[:index]) + s) in checker.restarts}
        difference, limit, flag = jump_rule(cpe, restarts)
        for s in range(seg.symbols):
            tx = sum(m.symbols for m in model.segments[:index]) + s
            if tx >= model.counted:
                break
            window = checker.windows.get(tx)
            powers = path_powers(result, s, delays, seg.Ng - model.receiver.base(index), seg.N)
            print(f"  {tx:4d} {mon_counts.get(tx, -1):4d} {hp_counts.get(tx, -1):4d} "
                  f"{window if window is not None else float('nan'):+8.2f} {cpe[s]:+10d} {difference[s]:6d} "
                  f"{limit[s]:6d} {'J' if flag[s] else '.'}{'R' if s in restarts else ' '}  "
                  f"{result.centres[s]:+6.0f} {result.spreads[s]:7.1f} {int(result.sets[s]):3d} "
                  f"{result.mer[s]:9.2f}  "
                  + " ".join(f"{v:+5.1f}" for v in powers[0]) + " | "
                  + " ".join(f"{v:+5.1f}" for v in powers[1]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
