"""Timed cases: python3 -m scv_model.acq --case NAME --sim BINARY --out DIR."""

import argparse
import concurrent.futures
import contextlib
import copy
import io
import os
import subprocess
import sys
import time

import numpy as np
from scipy import stats

from . import cases, cases_sync, check_diversity, fileio, gen, tuner
from . import params as P
from .check import Checker, model_count_test, occurrences, soft_error_bits
from .mapping import nearest_point

ADC_CYCLES = 23
STATE_MASK = 0xF
LOCKED = 1 << 4
AGC_SATURATED = 3 << 12
NOTCH_SHIFT = (14, 17)
IRQ_LOSS = 1 << 1
IRQ_LOCK = 1 << 0
TRACE_POLL = 1024
STATE_NAMES = ("idle", "agc", "search", "coarse", "fft", "int", "fill", "track", "tuner", "retry")
CONSTEL_NAMES = ("QPSK", "16-QAM", "64-QAM")


@contextlib.contextmanager
def genie_lo(folder):
    """Remove a stepping or drifting LO error from the model receiver's input.

    The model receiver knows one constant frequency offset, so for cases with
    an LO error it is given the samples without that error, as a genie.
    """
    lo = fileio.load_model(os.path.join(folder, "model.npz"))[0]["channel"].get("lo")
    undo = tuner.undo
    if lo:
        tuner.undo = lambda *args: tuner.lo_error(undo(*args), dict(lo, step=-lo.get("step", 0.0),
                                                                     drift=-lo.get("drift", 0.0)))
    try:
        yield
    finally:
        tuner.undo = undo


class Trial:
    """One simulated seed of a timed case and what it measured."""

    def __init__(self, folder, checks):
        self.folder = folder
        self.checks = checks
        self.problems = []
        self.notes = []
        self.first = None

    def problem(self, text):
        self.problems.append(text)

    def load(self):
        self.checker = Checker(self.folder)
        buffer = io.StringIO()
        with contextlib.redirect_stdout(buffer), genie_lo(self.folder):
            self.report = self.checker.run()
            self.report.print(self.folder)
        with open(os.path.join(self.folder, "check.log"), "w") as handle:
            handle.write(buffer.getvalue())
        self.model = self.checker.model
        self.regs = self.checker.regs if hasattr(self.checker, "regs") else {}
        self.first_sample = None
        self.trace = []
        path = os.path.join(self.folder, "trace.txt")
        if not os.path.isfile(path):
            raise fileio.FileError("trace.txt: missing")
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == "first_sample":
                    self.first_sample = int(fields[1])
                elif len(fields) == 3:
                    self.trace.append(tuple(int(f) for f in fields))
        if self.first_sample is None:
            raise fileio.FileError("trace.txt: no first sample")
        self.times = fileio.read_table(os.path.join(self.folder, "hp_times.txt"), 4)

    def period(self, index):
        seg = self.model.segments[index]
        return P.symbol_len(seg.mode, seg.guard) * P.CYCLES_PER_SAMPLE

    def sample_cycle(self, sample):
        return self.first_sample + sample * ADC_CYCLES

    def segment_sample(self, index, end=False):
        """ADC sample at which segment index begins (or ends) at the receiver."""
        genie = self.model.genie
        seg = self.model.segments[index]
        position = self.model.starts[index] + (seg.symbols * 2 * (seg.N + seg.Ng) if end else 0)
        return int((position + 2 * genie["delay"]) * (1 + genie["eps"]))

    def symbols(self):
        """HP symbols with the transmitted symbol they match and the cycle of their first beat."""
        out = []
        closed = [occ for occ in occurrences(self.checker.hp, 0, 2) if occ[-1, 2] == 1]
        if len(closed) != len(self.times):
            self.problem(f"{len(closed)} HP symbols with tlast but {len(self.times)} timed")
            return out
        for occ, times in zip(closed, self.times):
            if occ[0, 0] != times[0] or len(occ) != times[3]:
                self.problem(f"HP symbol {occ[0, 0]} does not match its time record {times.tolist()}")
                return out
            tx, score = self.checker.align_soft(occ, 0)
            whole = tx is not None and len(occ) == self.model.beats(tx)[0]
            out.append((int(occ[0, 0]), tx if whole else None, int(times[1]), score))
        return out

    def state_trace(self, since=0, period=1):
        steps = []
        for cycle, status, irq in self.trace:
            if cycle < since:
                continue
            state = status & STATE_MASK
            name = STATE_NAMES[state] if state < len(STATE_NAMES) else str(state)
            mark = f"{name}{'+L' if status & LOCKED else ''}"
            if not steps or steps[-1][1] != mark:
                steps.append((cycle, mark))
        return " ".join(f"{mark}@{(cycle - since) / period:.1f}" for cycle, mark in steps)

    def steps(self):
        """Period of the first entry into each sequencer state, of lock and of the first valid symbol."""
        period = self.period(0)
        seen = {}
        for cycle, status, _ in self.trace:
            state = status & STATE_MASK
            name = STATE_NAMES[state] if state < len(STATE_NAMES) else str(state)
            seen.setdefault(name, (cycle - self.first_sample) / period)
            if status & LOCKED:
                seen.setdefault("lock", (cycle - self.first_sample) / period)
        if self.first is not None:
            seen["valid"] = self.first
        return dict(sorted(seen.items(), key=lambda item: item[1]))

    def timeline(self):
        return " ".join(f"{name} {at:.1f}" for name, at in self.steps().items())

    def acquisition_steps(self):
        """Cycle at which each step of the acquisition timeline finished, None where it was not seen.

        Steps are taken from the attempt that led to the first delivered
        symbol, as the last entry into the state that marks each step before
        it. A state change is seen at the poll after it, so an entry is taken
        TRACE_POLL cycles early.
        """
        end = self.first_cycle if self.first_cycle is not None else float("inf")
        entry = {}
        previous = None
        for cycle, status, _ in self.trace:
            state = status & STATE_MASK
            name = STATE_NAMES[state] if state < len(STATE_NAMES) else str(state)
            if name != previous and cycle <= end:
                entry[name] = cycle - TRACE_POLL
                if name == "search":
                    entry.setdefault("first_search", cycle - TRACE_POLL)
            if status & LOCKED and "lock" not in entry and cycle <= end:
                entry["lock"] = cycle - TRACE_POLL
            previous = name
        return {"agc": entry.get("first_search"), "coarse": entry.get("fft"), "integer": entry.get("fill"),
                "framed": entry.get("track"), "lock": entry.get("lock"), "valid": self.first_cycle}

    def timeline_periods(self):
        """Acquisition steps in periods from the first sample."""
        period = self.period(0)
        return {key: (at - self.first_sample) / period for key, at in self.acquisition_steps().items()
                if at is not None}

    def search_span(self):
        """Periods at which the last guard search before the first valid symbol was seen to start and end."""
        end = self.first_cycle if self.first_cycle is not None else float("inf")
        span = None
        previous = None
        for cycle, status, _ in self.trace:
            if cycle > end:
                break
            state = status & STATE_MASK
            name = STATE_NAMES[state] if state < len(STATE_NAMES) else str(state)
            if name == "search" and previous != "search":
                span = [cycle, None]
            elif name != "search" and previous == "search":
                span[1] = cycle
            previous = name
        if span is None:
            return None
        period = self.period(0)
        return tuple(None if at is None else (at - self.first_sample) / period for at in span)

    def timeline_table(self):
        """The acquisition timeline against the specification's table."""
        measured = self.timeline_periods()
        lines = []
        for key, text, bound in cases_sync.TIMELINE:
            at = f"{measured[key]:5.1f}" if key in measured else " none"
            lines.append(f"{text:<50s} {bound if bound is not None else '-':>4}  {at}")
        return lines

    def limit_periods(self):
        """The acquisition limit in nominal symbol periods from the first sample, None without one.

        The limit counts symbols as received, and a clock offset of eps makes
        each one last 1 + eps nominal periods of the processing clock. The
        tuner's settling time, where it applies, is added as it is.
        """
        limit = self.checks.get("acq_limit")
        if not limit:
            return None
        limit *= 1 + self.model.genie.get("eps", 0.0)
        if self.model.config.get("afc_tuner"):
            limit += self.model.config["tuner_settle"] * 1024 / self.period(0)
        return limit

    def judge(self):
        for name in self.checks["rows"]:
            rows = [r for r in self.report.rows if r[0] == name]
            if not rows:
                self.problem(f"checker row '{name}' missing")
            elif not rows[0][1]:
                self.problem(f"{name}: {rows[0][2]}")
            elif "BER" in name:
                self.notes.append(f"{name}: {rows[0][2]}")
        delivered = self.symbols()
        valid = [d for d in delivered if d[1] is not None]
        period = self.period(0)
        self.first_cycle = None
        self.first_count = None
        if valid:
            self.first_cycle = valid[0][2]
            self.first_count = valid[0][0]
            self.first = (valid[0][2] - self.first_sample) / period
            self.first_tx = valid[0][1]
        limit = self.limit_periods()
        if limit:
            if self.first is None:
                self.problem("no valid symbol on the HP port")
            elif self.first > limit:
                self.problem(f"first valid symbol after {self.first:.3f} symbol periods, limit {limit:.3f}")
        if self.checks.get("no_slip"):
            self.check_slip(valid)
        if self.checks.get("clip"):
            self.check_clip()
        if self.checks.get("notch"):
            self.check_notch()
        if self.checks.get("loss"):
            self.check_loss(valid)
        if self.checks.get("no_loss"):
            self.check_no_loss()
        if self.checks.get("quiet_lock"):
            self.check_quiet_lock(valid, delivered)
        if self.checks.get("image"):
            self.check_image()
        if self.checks.get("refill_resume"):
            self.check_refill_resume(delivered)
        if self.checks.get("adc_held"):
            self.check_adc_held(valid)
        if self.checks.get("converge"):
            self.check_converge()
        if "int_offset" in self.checks:
            self.check_int_offset()
        if "attempts" in self.checks:
            self.check_attempts()
        if self.checks.get("locked"):
            self.check_locked()
        if self.checks.get("acq_register"):
            self.check_acq_register(delivered)
        if self.checks.get("symbol_errors"):
            self.check_symbol_errors(delivered)
        if self.checks.get("first_fill"):
            self.check_first_fill(delivered)
        if self.checks.get("settled"):
            self.check_settled(delivered)
        if "resync" in self.checks:
            self.check_resync(delivered)
        if "against_dead" in self.checks:
            self.check_against_dead()
        return not self.problems

    def check_against_dead(self):
        """The faded run against the same draw with the faded antenna dead (check_diversity.against_dead)."""
        gains = self.model.case["channel"]["branch_gain_db"]
        faded = int(np.argmin(gains))
        self.notes.append(f"branch {faded} faded by {-gains[faded]:.2f} dB")
        misses, notes = check_diversity.against_dead(self.checker, os.path.join(self.folder, "reference"), faded,
                                                     self.checks["against_dead"], self.first_sample)
        self.notes += notes
        for miss in misses:
            self.problem(f"against branch {faded} dead: {miss}")

    def resync_info(self):
        path = os.path.join(self.folder, "resync.txt")
        return fileio.read_pairs(path) if os.path.isfile(path) else None

    def check_resync(self, delivered):
        """CTRL.RESYNC written in a given sequencer state, at zero clock offset.

        The write must have landed in that state. From the first sample until
        the last judged symbol after the write has left, RATE must stay within
        the entry bound of the slope in ppm, because no clock offset is sent.
        RATE is the resampler's step less 2 in 2^-30 of a sample of the 2x
        stream, so 1 ppm is 2^31 / 10^6 LSB. The judged symbols are the first
        valid ones after the write, and every monitor cell of theirs must
        decide for the transmitted point. The first must leave within the
        relock bound of the write.
        """
        spec = self.checks["resync"]
        info = self.resync_info()
        if info is None:
            return self.problem("resync.txt missing, so CTRL.RESYNC was never written")
        period = self.period(0)
        cycle = info["cycle"]
        state = self.model.run["resync_state"]
        self.notes.append(f"CTRL.RESYNC written at {(cycle - self.first_sample) / period:.2f} periods, "
                          f"{(cycle - info['seen']) / period:.2f} period after state {state} was seen, "
                          f"in state {info['state']}")
        if info["state"] != state:
            self.problem(f"CTRL.RESYNC written in state {info['state']}, not in state {state}")

        # relock from the write
        valid = [d for d in delivered if d[1] is not None and d[2] > cycle]
        window = self.model.config.get("loss", 4)
        bound = 2 * cases_sync.ACQ_LIMIT + window
        if not valid:
            self.problem("no valid symbol after the re-synchronization")
        else:
            took = (valid[0][2] - cycle) / period
            self.notes.append(f"first valid symbol {took:.2f} periods after CTRL.RESYNC (relock bound {bound})")
            if took > bound:
                self.problem(f"first valid symbol {took:.2f} periods after CTRL.RESYNC, relock bound {bound}")

        # decisions of the first symbols after the write, on their monitor
        # cells, leaving out the carriers next to the ADC's 0 Hz, which the DC
        # loop reaches and the model does not
        judged = valid[:spec["symbols"]]
        if len(judged) < spec["symbols"]:
            self.problem(f"{len(judged)} valid symbols after CTRL.RESYNC, {spec['symbols']} needed")
        monitor = {}
        for occ, tx in self.checker.mon_aligned:
            monitor.setdefault(tx, occ)
        closed = {int(times[1]): occ for occ, times in
                  zip([occ for occ in occurrences(self.checker.hp, 0, 2) if occ[-1, 2] == 1], self.times)}
        texts = []
        wrong_total = 0
        for count, tx, first, _ in judged:
            values = closed[first][:, 3:5].reshape(-1)
            sent_bits = self.model.bits(tx, self.checker.odd(count))[0]
            signs = int(np.sum((values != 0) & ((values < 0) != (sent_bits == 1))))
            occ = monitor.get(tx)
            if occ is None:
                self.problem(f"symbol count {count} (transmitted {tx}) not on the monitor")
                continue
            carriers = occ[:, 1]
            data = check_diversity.data_of(self.model, tx, carriers)
            away = data & check_diversity.away_from_dc(self.model, tx, carriers)
            near = data & ~away
            cells = (occ[:, 5] + 1j * occ[:, 6]) / 512.0
            sent = check_diversity.sent_cells(self.model, tx)[carriers]
            wrong = np.abs(nearest_point(cells, *self.checker.constellation(tx)) - sent) > 1e-6
            wrong_total += int(np.sum(wrong & away))
            texts.append(f"{count}:{tx} {int(np.sum(wrong & away))} wrong of {int(away.sum())} cells "
                         f"({int(np.sum(wrong & near))} of {int(near.sum())} next to 0 Hz), soft values "
                         f"{signs} wrong and {int(np.sum(values == 0))} zero of {len(values)}")
        self.notes.append("decisions after CTRL.RESYNC (count:transmitted symbol): " + "; ".join(texts))
        if wrong_total:
            self.problem(f"{wrong_total} wrong decisions in the first {len(judged)} valid symbols after "
                         f"CTRL.RESYNC, carriers next to 0 Hz left out")

        # RATE through the fill
        path = os.path.join(self.folder, "rate.txt")
        if not os.path.isfile(path):
            return self.problem("rate.txt missing")
        rows = fileio.read_table(path, 2)
        if len(rows) == 0:
            return self.problem("rate.txt holds no RATE reading")
        firsts = {first for _, _, first, _ in judged}
        ends = [int(last) for _, first, last, _ in self.times if int(first) in firsts]
        end = max(ends) if ends else int(rows[-1, 0])
        words = np.array([int(v) - (1 << 32) if int(v) >= 1 << 31 else int(v) for v in rows[:, 1]])
        ppm = words / float(1 << 31) * 1e6
        inside = rows[:, 0] <= end
        worst = int(np.argmax(np.abs(ppm) * inside))
        limit = spec["rate_ppm"]
        self.notes.append(f"RATE up to {(end - self.first_sample) / period:.2f} periods: largest "
                          f"{ppm[worst]:+.1f} ppm (0x{int(rows[worst, 1]):08X}) at "
                          f"{(rows[worst, 0] - self.first_sample) / period:.2f} periods, limit {limit} ppm; "
                          f"last reading {ppm[-1]:+.1f} ppm")
        if abs(ppm[worst]) > limit:
            self.problem(f"RATE reads {ppm[worst]:+.1f} ppm (0x{int(rows[worst, 1]):08X}) at "
                         f"{(rows[worst, 0] - self.first_sample) / period:.2f} periods, limit {limit} ppm")

    def check_settled(self, delivered):
        """Bit errors of the delivered symbols against a settled model receiver.

        The checker's model follows the block's windows and pilot history, so
        it shares the errors of a window placed into intersymbol interference.
        The settled receiver keeps the centred window and its own interpolator
        centre and set, and the RTL's count on the same symbols must pass the
        checker's count rule against it.
        """
        results = self.model.receiver.run()
        closed = [occ for occ in occurrences(self.checker.hp, 0, 2) if occ[-1, 2] == 1]
        errors_rtl = errors_model = bits = 0.0
        for occ, (count, tx, _, _) in zip(closed, delivered):
            if tx is None or tx >= self.model.counted:
                continue
            odd = self.checker.odd(count)
            index, s = self.model.symbols[tx]
            sent = self.model.bits(tx, odd)[0]
            expect = results[index].soft_streams(s, odd, self.checker.soft4)[0]
            errors_rtl += soft_error_bits(occ[:, 3:5].reshape(-1), sent)
            errors_model += soft_error_bits(expect, sent)
            bits += len(sent)
        if not bits:
            return self.problem("no delivered symbol to compare with the settled model")
        ok, detail = model_count_test(errors_rtl, errors_model, bits)
        self.notes.append(f"against the settled model: {detail}")
        if not ok:
            self.problem(f"BER above a settled receiver's: {detail}")

    def fills(self):
        """First symbol count and transmitted symbol of every run of monitor symbols.

        The monitor carries every symbol that reaches the equalizer, so its
        counts step by one while a fill goes on, and a run of counts that does
        not follow the one before starts a new fill. The transmitted symbol of
        the first count comes from any aligned symbol of the same run.
        """
        counts = [int(occ[0, 0]) for occ in self.checker.mon_occs]
        tx_of = {id(occ): tx for occ, tx in self.checker.mon_aligned}
        runs = []
        for index, occ in enumerate(self.checker.mon_occs):
            if index == 0 or (counts[index] - counts[index - 1]) % 65536 != 1:
                runs.append([counts[index], None])
            tx = tx_of.get(id(occ))
            if tx is not None and runs[-1][1] is None:
                runs[-1][1] = tx - (counts[index] - runs[-1][0]) % 65536
        return [tuple(run) for run in runs]

    def check_first_fill(self, delivered):
        """The first stored symbol of every fill never leaves on the soft-bit ports."""
        runs = self.fills()
        if not runs:
            return self.problem("no monitor symbol to find the first stored symbol of a fill by")
        firsts = {tx for _, tx in runs if tx is not None}
        # a symbol that aligns to nothing is placed by its count alone
        first_counts = {count for count, _ in runs}
        self.notes.append("first stored symbol of each fill (count:transmitted symbol): "
                          + " ".join(f"{count}:{tx if tx is not None else '?'}" for count, tx in runs))
        leaked = [f"{count} (transmitted {tx})" for count, tx, _, _ in delivered
                  if tx in firsts or (tx is None and count in first_counts)]
        if leaked:
            self.problem(f"first stored symbol of a fill delivered: count {', '.join(leaked)}")

    def acquisition_starts(self):
        """Cycles at which an acquisition starts: the first sample, and every return to search.

        A return to search or AGC from fill, tracking or tuner settling, or
        while locked, is a loss, a starvation, a gap or a re-synchronization.
        A failed attempt retries from the FFT start or times out in search and
        does not start a new acquisition. The trace shows a change at the poll
        after it, so a start is taken TRACE_POLL cycles before that poll.
        """
        starts = [self.first_sample]
        previous, locked = None, False
        for cycle, status, _ in self.trace:
            state = status & STATE_MASK
            name = STATE_NAMES[state] if state < len(STATE_NAMES) else str(state)
            if name in ("search", "agc") and (previous in ("fill", "track", "tuner") or locked):
                starts.append(cycle - TRACE_POLL)
            previous, locked = name, bool(status & LOCKED)
        info = self.resync_info()
        if info is not None:
            starts = sorted(starts + [info["cycle"]])
        return starts

    def check_acq_register(self, delivered):
        """ACQ[7:0] against the time from the start of the last acquisition that delivered.

        ACQ counts to the last cell of the first delivered symbol reaching the
        deinterleaver and rounds to the nearest period. That cell is written
        before the symbol's first beat leaves, so the register is at most half
        a period above the time to that beat, and the specification puts it
        within one period below it. A start seen in the polled trace may lie
        up to TRACE_POLL cycles earlier.
        """
        if "ACQ" not in self.regs:
            return self.problem("ACQ not read")
        value = self.regs["ACQ"] & 0xFF
        starts = self.acquisition_starts()
        chosen = None
        for start in starts:
            after = [(tx, cycle) for _, tx, cycle, _ in delivered if cycle > start]
            if after:
                chosen = (start, after[0])
        if chosen is None:
            self.notes.append(f"ACQ[7:0] {value} with no delivered symbol")
            if value != 0:
                self.problem(f"ACQ[7:0] reads {value} although no symbol was delivered")
            return
        start, (tx, cycle) = chosen
        period = self.period(self.model.symbols[tx][0] if tx is not None else 0)
        measured = (cycle - start) / period
        slack = (TRACE_POLL if start != self.first_sample else 0) / period
        self.notes.append(f"ACQ[7:0] {value}, measured {measured:.2f} periods from the start of the "
                          f"acquisition at {(start - self.first_sample) / self.period(0):.2f} to the first "
                          f"beat of its first delivered symbol")
        if not measured - 1.0 <= value <= min(measured + 0.5 + slack, 255):
            self.problem(f"ACQ[7:0] reads {value}, measured {measured:.2f} periods to the first beat "
                         f"(bounds {measured - 1.0:.2f} to {measured + 0.5 + slack:.2f})")

    def check_symbol_errors(self, delivered):
        """Every delivered symbol must carry the bits of a settled receiver.

        A symbol whose errors exceed the 99.9th percentile of a Poisson count
        at twice the model's mean rate on the delivered symbols was disturbed,
        for example by a tuner step inside its window.
        """
        closed = [occ for occ in occurrences(self.checker.hp, 0, 2) if occ[-1, 2] == 1]
        counts = []
        for occ, (count, tx, _, _) in zip(closed, delivered):
            if tx is None:
                counts.append((count, None, 0.0, 0.0, 0))
                continue
            odd = self.checker.odd(count)
            sent = self.model.bits(tx, odd)[0]
            values = occ[:, 3:5].reshape(-1)
            expect = self.checker.model_soft(tx, odd)[0]
            counts.append((count, tx, soft_error_bits(values, sent), soft_error_bits(expect, sent), len(sent)))
        bits = sum(c[4] for c in counts)
        if not bits:
            return self.problem("no delivered symbol to count errors on")
        rate = sum(c[3] for c in counts) / bits
        wrong = []
        for count, tx, errors, _, length in counts:
            if tx is None:
                wrong.append(f"{count} (matches no transmitted symbol)")
            elif errors > stats.poisson.ppf(0.999, 2 * rate * length):
                wrong.append(f"{count} ({errors:.1f} of {length} bits wrong)")
        self.notes.append(f"{len(counts)} delivered symbols, model rate {rate:.2e}")
        if wrong:
            self.problem(f"delivered symbols with wrong bits: {', '.join(wrong)}")

    def check_locked(self):
        """No soft bit leaves while STATUS.LOCKED is 0.

        The trace holds STATUS as polled every TRACE_POLL cycles, so a change
        it records at cycle t happened after the poll before it. A beat counts
        as unlocked only where every possible time of the change puts it there.
        """
        slack = TRACE_POLL + 64
        steps = [(cycle, bool(status & LOCKED)) for cycle, status, _ in self.trace]
        changes = [steps[0]] if steps else []
        for step in steps[1:]:
            if step[1] != changes[-1][1]:
                changes.append(step)
        unlocked = []
        for index, (cycle, locked) in enumerate(changes):
            if not locked:
                end = changes[index + 1][0] - slack if index + 1 < len(changes) else None
                unlocked.append((cycle, end))
        early = []
        for count, first, last, _ in self.times:
            if any(start <= beat and (end is None or beat < end) for beat in (first, last)
                   for start, end in unlocked):
                early.append(int(count))
        if not self.trace:
            self.problem("no STATUS trace to judge LOCKED by")
        elif early:
            self.problem(f"soft bits of symbol counts {early} leave while STATUS.LOCKED is 0")

    def check_attempts(self):
        """ACQ[15:8] counts the failed attempts of the last acquisition."""
        expect = self.checks["attempts"]
        failed = (self.regs.get("ACQ", 0) >> 8) & 0xFF
        self.notes.append(f"failed attempts in ACQ[15:8]: {failed} (expected {expect})")
        if "ACQ" not in self.regs:
            self.problem("ACQ not read")
        elif failed != expect:
            self.problem(f"ACQ[15:8] reads {failed} failed attempts, expected {expect}")

    def check_int_offset(self):
        expect = self.checks["int_offset"]
        if "INT_OFFSET" not in self.regs:
            return self.problem("INT_OFFSET not read")
        value = self.regs["INT_OFFSET"] & 0x1FF
        value -= 0x200 if value & 0x100 else 0
        self.notes.append(f"INT_OFFSET {value} (expected {expect})")
        if value != expect:
            self.problem(f"INT_OFFSET {value}, expected {expect}")

    def check_converge(self):
        """Window placement from a start far off target.

        Ctrl acts on every chest result from the pilot-store fill on. The first
        result comes when the first fill symbol leaves chest, four fill symbols
        in, and its move lands at the second window start after it, so from the
        sixth symbol after the first one out of the data delay every window must
        be within one step of the target. Offsets are those of the model fitted
        to the block's cells, from the centre of the span free of intersymbol
        interference, which is the target while the paths span less than the guard.
        """
        step, settle, after = self.checks["converge"]
        windows = [(tx, self.checker.windows[tx]) for tx in sorted(self.checker.windows)]
        if not windows:
            return self.problem("no monitor symbol to measure the window on")
        trail = " ".join(f"{tx}:{offset:+.0f}" for tx, offset in windows)
        self.notes.append(f"window offsets from the target (symbol:offset): {trail}")
        start = max(self.checker.restarts) if self.checker.restarts else windows[0][0]
        judged = [(tx, offset) for tx, offset in windows if tx >= start + settle]
        outside = [f"{tx}:{offset:+.1f}" for tx, offset in judged if abs(offset) > step]
        if outside:
            self.problem(f"windows more than {step} samples from the target from symbol {start + settle} "
                         f"on: {' '.join(outside)}")
        if len(judged) < after:
            self.problem(f"{len(judged)} monitor symbols from symbol {start + settle} on, {after} needed "
                         f"to show the window stays")

    def check_slip(self, valid):
        txs = [tx for _, tx, _, _ in valid]
        steps = np.diff(txs) if len(txs) > 1 else np.array([])
        run = 1 + int(np.sum(steps == 1)) if len(txs) else 0
        self.notes.append(f"{len(txs)} valid symbols, {run} in unbroken sequence")
        if len(txs) < self.model.run["min_symbols"] or np.any(steps != 1):
            self.problem(f"transmitted symbols {txs} are not an unbroken run of at least "
                         f"{self.model.run['min_symbols']}")

    def check_clip(self):
        driven = self.checker.driven
        final = driven[self.model.run["samples"] - 1, 4:6]
        clips = [self.regs.get("CLIP0", 0), self.regs.get("CLIP1", 0)]
        saturated = [any(status & (1 << (12 + b)) for _, status, _ in self.trace) for b in range(2)]
        self.notes.append(f"agc words {final.tolist()} (limit 0), CLIP0 {clips[0]}, CLIP1 {clips[1]}, "
                          f"AGC saturated seen {saturated}")
        if np.any(final != 0):
            self.problem(f"gain words {final.tolist()} not at their limit 0")
        if min(clips) == 0:
            self.problem(f"clip counters {clips}")
        if not all(saturated):
            self.problem(f"STATUS AGC saturated per branch never set: {saturated}")

    def check_notch(self):
        locked = [max(((status >> NOTCH_SHIFT[b]) & 7).bit_count() for _, status, _ in self.trace)
                  if self.trace else 0 for b in range(2)]
        self.notes.append(f"notches locked per branch {locked}")
        if min(locked) == 0:
            self.problem(f"no notch locked in STATUS, per branch {locked}")

    def check_loss(self, valid):
        end = self.sample_cycle(self.segment_sample(0, end=True))
        back = self.sample_cycle(self.segment_sample(1))
        window = self.model.config.get("loss", 4)
        lost = self.period(0)
        loss_bound = (window + 2) * lost
        relock_bound = 2 * cases_sync.ACQ_LIMIT * self.period(1) + window * lost
        if not any(index == 0 for index, _ in [self.model.symbols[tx] for _, tx, _, _ in valid]):
            self.problem("no valid symbol before the signal was lost")
        # windows after the lost segment hold no signal, so its last three
        # symbols have such a window among their three neighbours
        last = self.model.segments[0].symbols - 1
        near_end = [tx for _, tx, _, _ in valid if self.model.symbols[tx] in
                    [(0, s) for s in range(last - 2, last + 1)]]
        if near_end:
            self.problem(f"transmitted symbols {near_end} delivered, within three symbols of a window "
                         f"without signal")
        raised = [cycle for cycle, _, irq in self.trace if irq & IRQ_LOSS]
        early = [cycle for cycle in raised if cycle < end]
        if early:
            self.problem(f"IRQ_STATUS.LOSS set {(end - early[0]) / lost:.2f} symbols before the signal ended")
        late = [cycle for cycle in raised if cycle >= end]
        if not late:
            self.problem("IRQ_STATUS.LOSS never set after the signal ended")
        else:
            took = late[0] - end
            self.notes.append(f"loss interrupt {took / lost:.2f} symbols after the signal ended "
                              f"(bound {loss_bound / lost:.0f})")
            if took > loss_bound:
                self.problem(f"loss after {took / lost:.2f} symbols, bound {loss_bound / lost:.0f}")
        after = [cycle for _, tx, cycle, _ in valid if self.model.symbols[tx][0] == 1]
        if not after:
            self.problem(f"no valid symbol of the returning signal (bound {relock_bound / self.period(1):.1f} "
                         f"symbols of the returning mode)")
        else:
            took = after[0] - back
            self.notes.append(f"relock {took / self.period(1):.2f} symbols of the returning mode after it "
                              f"returned (bound {relock_bound / self.period(1):.1f})")
            if took > relock_bound:
                self.problem(f"relock after {took / self.period(1):.2f} symbols, bound "
                             f"{relock_bound / self.period(1):.1f}")

    def locks(self):
        """Cycles of the polls at which STATUS.LOCKED was first seen set and first seen clear again."""
        spans, since = [], None
        for cycle, status, _ in self.trace:
            if status & LOCKED and since is None:
                since = cycle
            elif not status & LOCKED and since is not None:
                spans.append((since, cycle))
                since = None
        if since is not None:
            spans.append((since, None))
        return spans

    def check_quiet_lock(self, valid, delivered):
        """A lock under which no symbol is delivered ends 16 periods after it was declared.

        The windows of symbols checks["quiet_lock"][0] to [1], seven apart,
        hold no signal. Every symbol from three before the first to three
        after the last lies within three symbols of such a window, so none
        may leave, and no lock declared on them may outlast 16 periods. At
        least one must end exactly then, with IRQ_STATUS.LOSS and a new
        search, unless checks["quiet_rule"] is 0. A lock may also end
        earlier by the rule for bad symbols in a row. Both edges are seen at a poll, so
        each may have come up to a poll and an APB read earlier. After the
        dropouts end the receiver must deliver within the relock bound.
        """
        first, last = self.checks["quiet_lock"]
        period = self.period(0)
        slack = TRACE_POLL + 64
        start = self.sample_cycle(self.symbol_sample(first))
        end = self.sample_cycle(self.symbol_sample(last + 1))
        quiet_symbols = [tx for _, tx, _, _ in valid if first - 3 <= tx <= last + 3]
        if quiet_symbols:
            self.problem(f"transmitted symbols {quiet_symbols} delivered, within three symbols of a window "
                         f"without signal")
        unknown = [count for count, tx, cycle, _ in delivered if tx is None and cycle < end + 4 * period]
        if unknown:
            self.problem(f"symbol counts {unknown} delivered during the dropouts, matching no transmitted symbol")
        quiet = [(on, off) for on, off in self.locks() if start <= on < end + 4 * period]
        ended = [(on, off) for on, off in quiet if off is not None]
        self.notes.append("locks under the dropouts, declared and ended in periods from the first dropout: "
                          + (" ".join(f"{(on - start) / period:.2f}-"
                                      + (f"{(off - start) / period:.2f}" if off is not None else "end")
                                      for on, off in quiet) or "none"))
        exact = [(on, off) for on, off in ended if off - on - slack <= 16 * period <= off - on + slack]
        if self.checks.get("quiet_rule", 1) and not exact:
            self.problem("no lock under the dropouts ended 16 periods after it was declared, so the rule "
                         "was not reached")
        beats = [cycle for _, _, cycle, _ in delivered]
        for on, off in quiet:
            first_beat = min([cycle for cycle in beats if cycle > on] + [off if off is not None else float("inf")])
            if first_beat - on - slack > 16 * period:
                self.problem(f"lock declared at {(on - start) / period:.2f} periods outlasts 16 periods "
                             f"without a delivered symbol")
        for on, off in ended:
            searched = [cycle for cycle, status, _ in self.trace if cycle >= off
                        and STATE_NAMES[status & STATE_MASK] in ("search", "agc")]
            if not searched or searched[0] > off + slack:
                self.problem(f"no return to search when the lock of {(on - start) / period:.2f} periods ended")
        if ended:
            raised = [cycle for cycle, _, irq in self.trace if irq & IRQ_LOSS and cycle >= ended[0][1] - slack]
            if not raised or raised[0] > ended[0][1] + slack:
                self.problem("IRQ_STATUS.LOSS not set when the first quiet lock ended")
            relocked = [on for on, _ in self.locks() if on > ended[0][1]]
            if not relocked:
                self.problem("no lock after the first quiet lock ended")
        window = self.model.config.get("loss", 4)
        bound = (2 * cases_sync.ACQ_LIMIT + window) * period
        after = [cycle for _, tx, cycle, _ in valid if tx > last + 3]
        if not after:
            self.problem(f"no valid symbol after the dropouts ended (bound {bound / period:.0f} periods)")
        else:
            took = after[0] - end
            self.notes.append(f"first valid symbol {took / period:.2f} periods after the dropouts ended "
                              f"(bound {bound / period:.0f})")
            if took > bound:
                self.problem(f"first valid symbol {took / period:.2f} periods after the dropouts ended, "
                             f"bound {bound / period:.0f}")

    def bursts_in_window(self, tx):
        """Impulse bursts inside the FFT window of transmitted symbol tx, None when one straddles an edge.

        The window starts at the centre of the span free of intersymbol
        interference plus the offset that the checker fitted to the block's
        cells, and a burst within a guard of either edge counts as straddling.
        """
        if tx not in self.checker.windows:
            return None
        index, _ = self.model.symbols[tx]
        seg = self.model.segments[index]
        begin = self.symbol_sample(tx) + 2 * (seg.Ng / 2 + self.checker.windows[tx])
        finish = begin + 2 * seg.N
        length = int(self.model.genie.get("impulse_length", 0))
        inside = 0
        for at in np.atleast_1d(self.model.genie.get("impulses", [])):
            if begin + 2 * seg.Ng <= at and at + length <= finish - 2 * seg.Ng:
                inside += 1
            elif at + length > begin - 2 * seg.Ng and at < finish + 2 * seg.Ng:
                return None
        return inside

    def check_refill_resume(self, delivered):
        """The impulse refill corrects the first delivered symbols after each loss or mode change.

        A corrected symbol's last cell leaves the refill 44 (K + 1) cycles
        after its first cell entered, where a symbol without blanked instants
        passes in about the 4 K cycles that chest takes to send it, so its
        first HP beat comes about 40 K cycles later after its window. Symbols
        of each segment after the first whose window holds no burst give the
        pass-through latency. The first three delivered symbols of the
        segment whose window holds one whole burst must come at least 20 K
        cycles later than that, and every symbol without a burst earlier.
        """
        for index in range(1, len(self.model.segments)):
            seg = self.model.segments[index]
            carriers = self.model.tables.maps[seg.mode].K
            rows = []
            for count, tx, cycle, _ in delivered:
                if tx is None or self.model.symbols[tx][0] != index:
                    continue
                bursts = self.bursts_in_window(tx)
                if bursts is None:
                    continue
                end = self.sample_cycle(self.symbol_sample(tx) + 2 * (seg.Ng / 2 + self.checker.windows[tx] + seg.N))
                rows.append((tx, bursts, cycle - end))
            plain = [latency for _, bursts, latency in rows if bursts == 0]
            hit = [(tx, latency) for tx, bursts, latency in rows if bursts == 1][:3]
            self.notes.append(f"segment {index} latency from window end to first HP beat (symbol:bursts:cycles): "
                              + " ".join(f"{tx}:{bursts}:{latency:.0f}" for tx, bursts, latency in rows))
            if not plain:
                self.problem(f"segment {index}: no delivered symbol without a burst to take the pass-through "
                             f"latency from")
                continue
            if not hit:
                self.problem(f"segment {index}: no delivered symbol with one whole burst in its window")
                continue
            threshold = float(np.median(plain)) + 20 * carriers
            late = [tx for tx, latency in hit if latency < threshold]
            if late:
                self.problem(f"segment {index}: symbols {late} with a burst left without the refill's latency "
                             f"(below {threshold:.0f} cycles)")
            slow = [tx for tx, bursts, latency in rows if bursts == 0 and latency >= threshold]
            if slow:
                self.problem(f"segment {index}: symbols {slow} without a burst held as long as corrected ones")

    def check_no_loss(self):
        """IRQ_STATUS.LOSS stays clear while the signal is present.

        A bit seen at a poll was set after the poll before it, so a LOSS seen
        less than TRACE_POLL cycles after the signal ended may still have been
        set while it was present, and counts against the block.
        """
        period = self.period(0)
        end = self.sample_cycle(self.segment_sample(0, end=True))
        locks = [cycle for cycle, _, irq in self.trace if irq & IRQ_LOCK]
        raised = [cycle for cycle, _, irq in self.trace if irq & IRQ_LOSS]
        seen = [f"{label} {(found[0] - self.first_sample) / period:.2f}" for label, found
                in (("LOCK", locks), ("LOSS", raised)) if found]
        self.notes.append(f"IRQ_STATUS first seen set, in periods from the first sample: "
                          f"{', '.join(seen) or 'none'} (signal ends at {(end - self.first_sample) / period:.2f})")
        if raised and raised[0] - TRACE_POLL < end:
            self.problem(f"IRQ_STATUS.LOSS set at {(raised[0] - self.first_sample) / period:.2f} periods, "
                         f"while the signal is present")

    def symbol_sample(self, tx):
        """ADC sample at which transmitted symbol tx begins at the receiver."""
        index, s = self.model.symbols[tx]
        seg = self.model.segments[index]
        genie = self.model.genie
        position = self.model.starts[index] + s * 2 * (seg.N + seg.Ng)
        return (position + 2 * genie["delay"]) * (1 + genie["eps"])

    def check_image(self):
        """Residual I/Q image on the monitor cells, after the correction has settled.

        For a flat channel the image of carrier K-1-k lands on carrier k as
        nu conj(X[K-1-k]) after equalization, whatever the window position, so
        nu is fitted to the error of every active cell.
        """
        limit_db, settle = self.checks["image"]
        num, den, used = 0j, 0.0, 0
        for occ, tx in self.checker.mon_aligned:
            if self.symbol_sample(tx) < settle:
                continue
            index, s = self.model.symbols[tx]
            sent = self.model.tx[index]["cells"][s]
            carriers = occ[:, 1]
            error = (occ[:, 5] + 1j * occ[:, 6]) / 512.0 - sent[carriers]
            mirror = sent[len(sent) - 1 - carriers]
            num += np.sum(error * mirror)
            den += np.sum(np.abs(mirror) ** 2)
            used += 1
        if not used:
            return self.problem(f"no monitor symbol after sample {settle} to measure the image")
        image_db = 20 * np.log10(max(abs(num / den), 1e-12))
        self.notes.append(f"residual image {image_db:.1f} dBc over {used} symbols after sample {settle} "
                          f"(limit {limit_db} dBc)")
        if image_db > limit_db:
            self.problem(f"residual image {image_db:.1f} dBc, limit {limit_db} dBc")

    def check_adc_held(self, valid):
        """ADC domain held in reset past the starvation timeout, then released."""
        run = self.model.run
        start = self.sample_cycle(run["reset_adc_at"])
        end = self.sample_cycle(run["reset_adc_at"] + run["reset_len"])
        starve = self.model.config["starve"] * 64
        period = self.period(0)
        window = self.model.config.get("loss", 4)
        relock_bound = 2 * cases_sync.ACQ_LIMIT * period + window * period
        raised = [cycle for cycle, _, irq in self.trace if irq & IRQ_LOSS and cycle >= start]
        if not raised:
            self.problem("IRQ_STATUS.LOSS never set while the ADC domain was held in reset")
        else:
            took = raised[0] - start
            self.notes.append(f"loss {took} cycles after the ADC reset began (starvation timeout {starve}, "
                              f"trace polled every {TRACE_POLL} cycles)")
            if took > starve + TRACE_POLL:
                self.problem(f"loss {took} cycles after the reset began, bound {starve} + {TRACE_POLL}")
        after = [cycle for _, _, cycle, _ in valid if cycle > end]
        if not after:
            self.problem("no valid symbol after the ADC reset")
        else:
            took = after[0] - end
            self.notes.append(f"relock {took / period:.2f} symbols after the reset ended "
                              f"(bound {relock_bound / period:.0f})")
            if took > relock_bound:
                self.problem(f"relock after {took / period:.2f} symbols, bound {relock_bound / period:.0f}")

    def line(self, seed):
        chan = self.model.case["channel"]
        seg = self.model.segments[0]
        first = f"{self.first:6.2f}" if self.first is not None else "  none"
        count = f"{self.first_count:5d}" if self.first_count is not None else " none"
        text = (f"seed {seed:3d}  {P.REGION[seg.mode]} guard 1/{P.GUARD_DIVISOR[seg.guard]:<2d}  "
                f"{CONSTEL_NAMES[seg.constel]:<6s}  "
                f"offset {chan.get('freq_offset', 0.0):+8.3f}  clock {chan.get('sco_ppm', 0.0):+7.2f} ppm  "
                f"delay {chan.get('delay', 0.0):+9.1f}  "
                f"first valid symbol {first}  count {count}  ACQ {self.regs.get('ACQ', 0) & 0xFF:3d}  "
                f"{'ok' if not self.problems else 'miss'}")
        text += f"\n    timeline (state and period of first entry): {self.timeline()}"
        span = self.search_span()
        if span is not None:
            until = f"{span[1]:.2f}" if span[1] is not None else "the end of the trace"
            text += f"\n    guard search that led to the first valid symbol: {span[0]:.2f} to {until} periods"
        text += "\n    acquisition step (period by whose end: plan, measured)"
        text += "".join(f"\n      {line}" for line in self.timeline_table())
        for note in self.notes:
            text += f"\n    {note}"
        if self.problems:
            text += "\n    " + "\n    ".join(self.problems)
            text += f"\n    state trace (state@symbol, +L locked): {self.state_trace(self.first_sample, self.period(0))}"
        return text


def fade_draw(checks, seed):
    """Faded branch and fade in dB of a trial.

    The branch alternates from branch 1, and each pair of trials takes the
    next of the parts of the fade range in the order top, bottom, second from
    the top, second from the bottom and so on, with the fade drawn inside it.
    The top and bottom parts take the ends of the range themselves, so that
    the first four trials fade each branch by exactly the largest and the
    smallest fade.
    """
    index = seed - checks.get("first_seed", 1)
    parts = checks["fade_parts"]
    step = (index // 2) % parts
    part = parts - 1 - step // 2 if step % 2 == 0 else step // 2
    rng = np.random.default_rng(np.random.SeedSequence([seed, 0xFAD]))
    within = 1.0 if part == parts - 1 else 0.0 if part == 0 else float(rng.uniform(0, 1))
    low, high = checks["fade"]
    return 1 - index % 2, round(low + (high - low) * (part + within) / parts, 2)


def generate(name, folder, seed, reference=False):
    """The case generator, with the draws of the case's checks applied to it.

    A case may list constellations, one of which is drawn per trial, and an
    arrival span, within which the stream start is drawn with the signal on
    air at enable. Each draw has its own seed sequence, so the parameters that
    the generator draws itself are those of the seed alone. The reference run
    of a faded trial removes the faded branch's signal and keeps everything
    else, the noise included, because the channel draws the same numbers for
    any branch gain.
    """
    original = cases.CASES[name]
    checks = original.get("checks", {})
    if not {"constellations", "arrival", "fraction", "dead", "fade"} & set(checks):
        return gen.generate(name, folder, seed)
    case = copy.deepcopy(original)
    if "fraction" in checks:
        # integer part from -3 to +3, then the fraction
        rng = np.random.default_rng(np.random.SeedSequence([seed, 0xF7A]))
        low, high = checks["fraction"]
        case["channel"]["freq_offset"] = round(int(rng.integers(-3, 4)) + float(rng.uniform(low, high)), 3)
    if "dead" in checks:
        case["channel"]["branch_gain_db"] = [-300.0 if b == checks["dead"] else 0.0 for b in range(2)]
    if "fade" in checks:
        faded, fade = fade_draw(checks, seed)
        case["channel"]["branch_gain_db"] = [(-300.0 if reference else -fade) if b == faded else 0.0
                                             for b in range(2)]
    if "constellations" in checks:
        rng = np.random.default_rng(np.random.SeedSequence([seed, 0xC57]))
        choices = checks["constellations"]
        for segment in case["segments"]:
            segment["constel"] = int(choices[rng.integers(len(choices))])
    if "arrival" in checks:
        # one draw in each of as many equal parts of the span as there are
        # trials, so that a few trials still cover the whole symbol
        rng = np.random.default_rng(np.random.SeedSequence([seed, 0xA77]))
        parts = checks.get("arrival_parts", checks.get("trials", 1))
        part = (seed - checks.get("first_seed", 1)) % parts + float(rng.uniform(0, 1))
        case["channel"]["delay"] = round(-part / parts * checks["arrival"], 3)
        case["lead"] = 0
    cases.CASES[name] = case
    try:
        return gen.generate(name, folder, seed)
    finally:
        cases.CASES[name] = original


def run_one(name, seed, out, sim, sim_args, timeout):
    folder = os.path.join(out, f"seed{seed}")
    os.makedirs(folder, exist_ok=True)
    started = time.time()
    env = dict(os.environ)
    # A coverage file named by the caller is shared by every trial, so each
    # trial writes a copy of its own next to it
    cover = "+verilator+coverage+file+"
    sim_args = [arg.replace(".dat", f"_seed{seed}.dat") if arg.startswith(cover) else arg for arg in sim_args]
    steps = [
        ("generator", [sys.executable, "-m", "scv_model.acq", "--generate", "--case", name, "--out", folder,
                       "--seed", str(seed)]),
        ("simulation", [sim, f"+test={name}", f"+case_dir={folder}", f"+seed={seed}",
                        f"{cover}{folder}/coverage.dat"] + sim_args),
    ]
    # the same draw with the faded antenna dead, in a folder of its own
    if "against_dead" in cases.get(name)["checks"]:
        dead = os.path.join(folder, "reference")
        os.makedirs(dead, exist_ok=True)
        steps += [
            ("reference generator", [sys.executable, "-m", "scv_model.acq", "--generate", "--reference",
                                     "--case", name, "--out", dead, "--seed", str(seed)]),
            ("reference simulation", [sim, f"+test={name}", f"+case_dir={dead}", f"+seed={seed}",
                                      f"{cover}{dead}/coverage.dat"] + sim_args),
        ]
    for label, command in steps:
        at = os.path.join(folder, "reference") if label.startswith("reference") else folder
        log = os.path.join(at, "gen.log" if label.endswith("generator") else "sim.log")
        try:
            with open(log, "w") as handle:
                code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env,
                                      timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return seed, False, f"seed {seed:3d}  {label} timed out after {timeout} s", time.time() - started, {}
        if code != 0:
            with open(log) as handle:
                lines = [line.strip() for line in handle if "ERROR" in line or "Error" in line]
            detail = lines[0] if lines else f"exit code {code}"
            trial = Trial(folder, cases.get(name)["checks"])
            trace = ""
            try:
                trial.load()
                trace = f"\n    state trace: {trial.state_trace(trial.first_sample, trial.period(0))}"
            except Exception:
                pass
            return seed, False, f"seed {seed:3d}  {label} failed: {detail}{trace}", time.time() - started, {}
    trial = Trial(folder, cases.get(name)["checks"])
    steps = {}
    try:
        trial.load()
        ok = trial.judge()
        text = trial.line(seed)
        steps = trial.timeline_periods()
    except Exception as err:  # a trial that cannot be judged fails
        ok, text = False, f"seed {seed:3d}  not judged: {type(err).__name__}: {err}"
    return seed, ok, text, time.time() - started, steps


def main(argv=None):
    parser = argparse.ArgumentParser(prog="scv_model.acq")
    parser.add_argument("--case", required=True)
    parser.add_argument("--sim")
    parser.add_argument("--generate", action="store_true", help="write the case files of --seed and stop")
    parser.add_argument("--reference", action="store_true",
                        help="with --generate, write the draw with the faded antenna dead")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sim-args", default="")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--seeds", help="first-last, overriding the case's trials")
    parser.add_argument("--all", action="store_true",
                        help="run every trial even when enough have missed to decide the case")
    args = parser.parse_args(argv)
    if args.generate:
        generate(args.case, args.out, args.seed, args.reference)
        print(f"gen: {args.case} seed {args.seed}{' with the faded antenna dead' if args.reference else ''}, "
              f"{cases.LENGTH} length -> {args.out}")
        return 0
    if not args.sim:
        parser.error("--sim is needed unless --generate")
    checks = cases.get(args.case)["checks"]
    trials = checks.get("trials", 1)
    first_seed = checks.get("first_seed", 1)
    seeds = list(range(first_seed, first_seed + trials))
    if args.seeds:
        first, last = (int(v) for v in args.seeds.split("-"))
        seeds = list(range(first, last + 1))
    need = checks.get("need", len(seeds)) if not args.seeds else len(seeds)
    sim_args = args.sim_args.split()
    # Once the trials run have decided the case, no further seed is started
    # unless --all. Seeds are submitted one per free worker, because a call
    # already queued in the pool counts as running and cannot be cancelled.
    results = []

    def decided():
        missed = sum(not result[1] for result in results)
        return missed > len(seeds) - need or len(results) - missed >= need

    waiting = list(seeds)
    workers = max(1, args.jobs)
    with concurrent.futures.ProcessPoolExecutor(max_workers=workers) as pool:
        running = set()
        while True:
            while waiting and len(running) < workers and (args.all or checks.get("all_trials") or not decided()):
                running.add(pool.submit(run_one, args.case, waiting.pop(0), args.out, args.sim, sim_args,
                                        args.timeout))
            if not running:
                break
            done, running = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            results.extend(future.result() for future in done)
    results.sort()
    passed = 0
    for seed, ok, text, wall, _ in results:
        passed += ok
        print(f"{text}\n    {wall:.0f} s")
    # median period of each step over the trials that reached it
    names = {}
    for result in results:
        for step, at in result[4].items():
            names.setdefault(step, []).append(at)
    if names:
        print("acquisition timeline, median over the trials that reached each step (plan, measured, trials):")
        for key, text, bound in cases_sync.TIMELINE:
            at = f"{np.median(names[key]):5.1f}" if key in names else " none"
            print(f"  {text:<50s} {bound if bound is not None else '-':>4}  {at}  ({len(names.get(key, []))})")
    skipped = [seed for seed in seeds if seed not in {result[0] for result in results}]
    if skipped:
        print(f"seeds {', '.join(map(str, skipped))} not run: {passed} passes and {len(results) - passed} "
              f"misses already decide the case (--all, or TRIAL_ALL=1 in make, runs them)")
    limit = checks.get("acq_limit")
    print(f"{args.case}: {passed} of {len(seeds)} trials pass, at least {need} needed"
          + (f", {len(skipped)} not run" if skipped else "")
          + (f", first valid soft bits within {limit} symbol periods of enable" if limit else ""))
    return 0 if passed >= need else 1


if __name__ == "__main__":
    sys.exit(main())
