#!/usr/bin/env python3
"""Stimulus and NumPy expectations for the scv_fft testbenches."""
import argparse

import numpy as np

SAMPLE_MAX = (1 << 15) - 1
WORD_MAX = (1 << 17) - 1
KINDS = ("random", "full", "tone", "impulse")


def engine_input(rng, size, kind):
    if kind == "random":
        values = rng.normal(0.0, 6000.0, size) + 1j * rng.normal(0.0, 6000.0, size)
        values = np.clip(np.round(values.real), -SAMPLE_MAX, SAMPLE_MAX) + 1j * np.clip(
            np.round(values.imag), -SAMPLE_MAX, SAMPLE_MAX)
    elif kind == "full":
        values = rng.choice([-WORD_MAX - 1, WORD_MAX], size) + 1j * rng.choice([-WORD_MAX - 1, WORD_MAX], size)
    elif kind == "tone":
        bin_index = int(rng.integers(1, size))
        phase = rng.uniform(0.0, 2.0 * np.pi)
        values = 0.99 * WORD_MAX * np.exp(1j * (2.0 * np.pi * bin_index * np.arange(size) / size + phase))
        values = np.round(values.real) + 1j * np.round(values.imag)
    else:
        values = np.zeros(size, dtype=complex)
        values[int(rng.integers(0, size))] = WORD_MAX - 1j * (WORD_MAX // 2)
    return values.astype(complex)


def transform(values, inverse):
    if inverse:
        return np.fft.ifft(values) * len(values)
    return np.fft.fft(values)


def write_case(handle, log2_size, inverse, kind, values):
    expected = transform(values, inverse)
    handle.write(f"{log2_size} {int(inverse)} {KINDS.index(kind)}\n")
    for value in values:
        handle.write(f"{int(value.real)} {int(value.imag)}\n")
    for value in expected:
        handle.write(f"{value.real:.4f} {value.imag:.4f}\n")


def engine_cases(path, seed, min_log2, max_log2, directions=(False, True), kinds=KINDS):
    rng = np.random.default_rng(seed)
    cases = []
    for log2_size in range(min_log2, max_log2 + 1):
        for inverse in directions:
            for kind in kinds:
                cases.append((log2_size, inverse, kind))
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(cases)}\n")
        for log2_size, inverse, kind in cases:
            write_case(handle, log2_size, inverse, kind, engine_input(rng, 1 << log2_size, kind))


GUARD_LOG2 = {"1/32": 5, "1/16": 4, "1/8": 3, "1/4": 2}
GUARD_CODE = {"1/32": 0, "1/16": 1, "1/8": 2, "1/4": 3}


class Scenario:
    """Reference framer: where each window lies, whether it survives, and its tag."""

    def __init__(self, name, cycles_per_sample, seed):
        self.name = name
        self.cycles_per_sample = cycles_per_sample
        self.rng = np.random.default_rng(seed)
        self.index0 = (1 << 32) - 3000
        self.runs = []
        self.moves = {}
        self.gaps = {}
        self.holds = {}
        self.stops = {}
        self.resets = {}
        self.blanks = []
        self.int_offset = -3
        self.sp_offset = 2
        self.cir_mode = 0
        self.cycle_check = 0

    def add_run(self, at, log2_size, guard, start_after, windows):
        self.runs.append({"at": at, "log2": log2_size, "guard": guard, "start": at + start_after,
                          "windows": windows})

    def windows(self):
        """Every framed window in strobe order, counts restarting after a reset."""
        result = []
        strobe = 0
        count = 0
        for run in self.runs:
            size = 1 << run["log2"]
            period = size + (size >> GUARD_LOG2[run["guard"]])
            start = run["start"]
            offset = 0
            for _ in range(run["windows"]):
                result.append({"strobe": strobe, "count": count, "log2": run["log2"], "first": start,
                               "win_offset": offset})
                move = self.moves.get(strobe, 0)
                start += period + move
                offset += move
                if strobe in self.resets:
                    count = -1
                strobe += 1
                count += 1
        return result

    def dropped(self):
        drops = {}
        for strobe in self.gaps:
            drops[strobe] = "gap"
        for strobe in self.holds:
            drops[strobe + 2] = "overrun"
        for strobe in self.stops:
            drops[strobe] = "stop"
        for strobe, (_, _, lost) in self.resets.items():
            for lost_strobe in lost:
                drops[lost_strobe] = "reset"
        return drops

    def write(self, folder):
        windows = self.windows()
        last = windows[-1]
        total = last["first"] + 2 * (1 << last["log2"]) + 200
        shape = (2, total)
        samples = np.round(self.rng.normal(0.0, 3000.0, shape)) + 1j * np.round(self.rng.normal(0.0, 3000.0, shape))
        samples = np.clip(samples.real, -32767, 32767) + 1j * np.clip(samples.imag, -32767, 32767)
        blank = np.zeros(shape, dtype=int)
        for branch, position in self.blanks:
            blank[branch, position] = 1
            samples[branch, position] = 0
        with open(f"{folder}/{self.name}_stim.txt", "w", encoding="ascii") as handle:
            handle.write(f"{self.index0} {total}\n")
            for n in range(total):
                handle.write(" ".join(f"{int(samples[b, n].real)} {int(samples[b, n].imag)} {blank[b, n]}"
                                      for b in range(2)) + "\n")
        with open(f"{folder}/{self.name}_scen.txt", "w", encoding="ascii") as handle:
            handle.write(f"cycles {self.cycles_per_sample}\nint_offset {self.int_offset}\n")
            handle.write(f"sp_offset {self.sp_offset}\ncir_mode {self.cir_mode}\ncycle_check {self.cycle_check}\n")
            for run in self.runs:
                handle.write(f"run {run['at']} {int(run['log2'] == 13)} {GUARD_CODE[run['guard']]} "
                             f"{(self.index0 + run['start']) & 0xFFFFFFFF}\n")
            for strobe, move in self.moves.items():
                handle.write(f"move {strobe} {move}\n")
            for strobe, offset in self.gaps.items():
                handle.write(f"gap {strobe} {offset}\n")
            for strobe, offset in self.holds.items():
                handle.write(f"hold {strobe} {strobe + 2} {offset}\n")
            for strobe, offset in self.stops.items():
                handle.write(f"stop {strobe} {offset}\n")
            for strobe, (offset, cycles, _) in self.resets.items():
                handle.write(f"reset {strobe} {offset} {cycles}\n")
            handle.write("end 0\n")
        drops = self.dropped()
        delivered = [w for w in windows if w["strobe"] not in drops]
        with open(f"{folder}/{self.name}_expect.txt", "w", encoding="ascii") as handle:
            handle.write(f"{len(delivered)}\n")
            pending = {"gap": False, "overrun": False}
            for window in windows:
                reason = drops.get(window["strobe"])
                if reason in pending:
                    pending[reason] = True
                if reason == "reset":
                    pending = {"gap": False, "overrun": False}
                if reason is not None:
                    continue
                size = 1 << window["log2"]
                first = window["first"]
                segment = samples[:, first:first + size]
                blanks = int(np.count_nonzero(blank[:, first:first + size].any(axis=0)))
                spectra = np.fft.fft(segment, axis=1)
                win_start = (self.index0 + first) & 0xFFFFFFFF
                handle.write(f"{window['count']} {window['log2']} {window['win_offset']} "
                             f"{int(pending['overrun'])} {int(pending['gap'])} {blanks} {win_start}\n")
                for m in range(size):
                    handle.write(f"{spectra[0, m].real:.3f} {spectra[0, m].imag:.3f} "
                                 f"{spectra[1, m].real:.3f} {spectra[1, m].imag:.3f}\n")
                pending = {"gap": False, "overrun": False}


def framer_2k(folder, seed):
    scenario = Scenario("framer_2k", 16, seed)
    scenario.add_run(200, 11, "1/4", 300, 12)
    scenario.moves = {1: 3, 3: -5}
    scenario.gaps = {5: 1000}
    scenario.holds = {7: 1000}
    third = scenario.runs[0]["start"] + 2 * 2560
    scenario.blanks = [(0, third + n) for n in range(10)]
    scenario.blanks += [(1, third + 5 + n) for n in range(8)]
    scenario.write(folder)
    engine_cases(f"{folder}/framer_2k_cir.txt", seed + 1, 6, 12, directions=(True,))


def cycles_8k(folder, seed):
    scenario = Scenario("cycles_8k", 46, seed)
    scenario.add_run(200, 13, "1/32", 300, 3)
    scenario.cir_mode = 1
    scenario.cycle_check = 1
    scenario.write(folder)
    engine_cases(f"{folder}/cycles_8k_cir.txt", seed + 1, 12, 12, directions=(True,), kinds=("random",))


def switch_reset(folder, seed):
    # 2K stopped inside its fourth window, 8K cut by a reset while the engine
    # works on its second symbol, then 2K again with the count restarted
    scenario = Scenario("switch_reset", 16, seed)
    scenario.add_run(200, 11, "1/8", 300, 4)
    scenario.stops = {3: 700}
    restart = 200 + 300 + 3 * 2304 + 1500
    scenario.add_run(restart, 13, "1/32", 400, 3)
    scenario.resets = {6: (2000, 40, (5, 6))}
    again = restart + 400 + 2 * 8448 + 4000
    scenario.add_run(again, 11, "1/4", 300, 2)
    scenario.write(folder)
    engine_cases(f"{folder}/switch_reset_cir.txt", seed + 1, 6, 6, directions=(True,), kinds=("random",))


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    engine = sub.add_parser("engine")
    engine.add_argument("out")
    engine.add_argument("--seed", type=int, default=1)
    engine.add_argument("--min-log2", type=int, default=2)
    engine.add_argument("--max-log2", type=int, default=13)
    for name in ("framer_2k", "cycles_8k", "switch_reset"):
        unit = sub.add_parser(name)
        unit.add_argument("folder")
        unit.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    if args.command == "engine":
        engine_cases(args.out, args.seed, args.min_log2, args.max_log2)
    else:
        globals()[args.command](args.folder, args.seed)


if __name__ == "__main__":
    main()
