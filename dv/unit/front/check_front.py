#!/usr/bin/env python3
"""Checks the front outputs logged by tb_front against NumPy measurements."""
import argparse
import os
import sys

import numpy as np

from gen_front import BURST_LENGTH, DC_STEP, DC_STEP_AT, EDGE_PROBES, QUIET_SPAN, RUN_SWITCH_AT

TUNER_DB_PER_STEP = 0.025
SYMBOL_SAMPLES = 5120  # one 2K symbol with guard 1/4
FALSE_RUNS_MAX = 0.5  # per branch and symbol
SETTLE = 5000


def load(out_dir, name):
    out = np.loadtxt(os.path.join(out_dir, f"out_{name}.txt"), dtype=np.int64, ndmin=2)
    adc = np.loadtxt(os.path.join(out_dir, f"adc_{name}.txt"), dtype=np.int64, ndmin=2)
    return out, adc


def image_rejection_db(x):
    """Image rejection ratio of a complex stream from its second-order moments."""
    x = x - np.mean(x)
    p_re = np.mean(x.real ** 2)
    p_im = np.mean(x.imag ** 2)
    gain = np.sqrt(p_im / p_re)
    phase = np.arcsin(np.mean(x.real * x.imag) / np.sqrt(p_re * p_im))
    num = 1 + 2 * gain * np.cos(phase) + gain ** 2
    den = 1 - 2 * gain * np.cos(phase) + gain ** 2
    return 10 * np.log10(num / den)


def align(out_re, adc_i, dc):
    """Lag of the ADC log against the output stream, from the captured values."""
    best, best_lag = None, 0
    probe = out_re[5000:7000].astype(float)
    for lag in range(-200, 200):
        ref = 16.0 * (adc_i[5000 + lag:7000 + lag] - dc)
        err = np.median(np.abs(probe - ref))
        if best is None or err < best:
            best, best_lag = err, lag
    return best_lag, best


class Results:
    def __init__(self):
        self.rows = []
        self.failed = False

    def add(self, case, what, value, limit, ok):
        self.rows.append((case, what, value, limit, "pass" if ok else "FAIL"))
        self.failed |= not ok

    def report(self):
        width = max(len(r[1]) for r in self.rows)
        for case, what, value, limit, verdict in self.rows:
            print(f"{case:6s} {what:{width}s} {value:>10s} {limit:>12s} {verdict}")


def check_zif(out_dir, res):
    out, adc = load(out_dir, "zif")
    lag, _ = align(out[:, 0], adc[:, 0], 60)
    # Whole generated symbols, whose signal mean is exactly zero
    first, last = 16 * 4096 - lag, 21 * 4096 - lag
    tail = slice(len(out) - 30000, len(out))
    for b in range(2):
        y = out[tail, 3 * b] + 1j * out[tail, 3 * b + 1]
        x_in = adc[len(adc) - 30000:, 2 * b] + 1j * adc[len(adc) - 30000:, 2 * b + 1]
        irr_in = image_rejection_db(x_in.astype(complex))
        irr_out = image_rejection_db(y.astype(complex))
        res.add("zif", f"branch {b} image rejection in", f"{irr_in:.1f} dB", "< 30 dB", irr_in < 30)
        res.add("zif", f"branch {b} image rejection out", f"{irr_out:.1f} dB", ">= 40 dB",
                irr_out >= 40)
        whole = out[first:last, 3 * b] + 1j * out[first:last, 3 * b + 1]
        dc = np.abs(np.mean(whole)) / 16
        res.add("zif", f"branch {b} residual DC (60, -45 LSB in)", f"{dc:.2f} LSB", "< 2 LSB",
                dc < 2)


def settle_samples(adc, start, length, branch, target, window=1024):
    """Samples from a level step until the RMS of I + jQ stays within 1 dB of the target."""
    x = adc[start:start + length, 2 * branch:2 * branch + 2].astype(float)
    count = len(x) // window
    blocks = x[:count * window].reshape(count, window, 2)
    error = 20 * np.log10(np.sqrt(np.sum(np.mean(blocks ** 2, axis=1), axis=1)) / target + 1e-12)
    inside = np.abs(error) < 1.0
    for i in range(count):
        if inside[i:].all():
            return i * window
    return length


def check_agc(out_dir, res):
    _, adc = load(out_dir, "agc")
    target = 0x40 * 8
    # One 2K symbol with guard 1/4 lasts 5120 ADC samples
    for seg, label in ((0, "-20 dB"), (1, "+25 dB")):
        for b in range(2):
            samples = settle_samples(adc, seg * 20000, 20000, b, target)
            res.add("agc", f"branch {b} settling after {label} step", f"{samples}", "< 5120",
                    samples < 5120)
    for seg, label in ((0, "-20 dB"), (1, "+25 dB"), (3, "0 dB")):
        end = (seg + 1) * 20000
        for b in range(2):
            window = adc[end - 5000:end]
            rms = np.sqrt(np.mean(window[:, 2 * b] ** 2 + window[:, 2 * b + 1] ** 2))
            error = 20 * np.log10(rms / target)
            res.add("agc", f"branch {b} level after {label} step", f"{error:+.2f} dB", "+-1 dB",
                    abs(error) <= 1.0)
    sat = adc[55000:60000]
    for b in range(2):
        word_at_floor = np.all(sat[:, 4 + b] == 0)
        res.add("agc", f"branch {b} word at minimum at +60 dB", str(int(sat[-1, 4 + b])), "0",
                word_at_floor)
        res.add("agc", f"branch {b} saturated flag at +60 dB", str(int(sat[-1, 6 + b])), "1",
                sat[-1, 6 + b] == 1)
        res.add("agc", f"branch {b} saturated flag at the end", str(int(adc[-1, 6 + b])), "0",
                adc[-1, 6 + b] == 0)


def check_runs(out_dir, case_dir, res, name, counts):
    """Every burst sample flagged, each run exactly from blank_pre before to blank_post after it.

    counts gives (first sample, blank_pre, blank_post) in order. Near a burst
    the signal stays under the threshold, so the run edges are exact there.
    """
    out, adc = load(out_dir, name)
    starts = np.load(os.path.join(case_dir, f"case_{name}_impulses.npy"))
    lag, err = align(out[:, 0], adc[:, 0], 0)
    res.add(name, "output against ADC log", f"{err / 16:.2f} LSB", "< 4 LSB", err < 64)
    for b in range(2):
        flagged = np.zeros(len(adc), bool)
        index = np.arange(len(out)) + lag
        inside = (index >= 0) & (index < len(adc))
        flagged[index[inside]] = out[inside, 3 * b + 2] != 0
        zeroed = np.all(out[out[:, 3 * b + 2] != 0][:, [3 * b, 3 * b + 1]] == 0)
        expected = np.zeros(len(adc), bool)
        near = np.zeros(len(adc), bool)
        for start in starts:
            pre, post = [(p, q) for first, p, q in counts if start >= first][-1]
            expected[start - pre:start + BURST_LENGTH + post] = True
            near[start - QUIET_SPAN:start + BURST_LENGTH + QUIET_SPAN] = True
        burst = np.zeros(len(adc), bool)
        for start in starts:
            burst[start:start + BURST_LENGTH] = True
        hit = np.count_nonzero(flagged & burst)
        wrong = np.count_nonzero((flagged != expected) & near)
        outside = np.count_nonzero(flagged[SETTLE:] & ~near[SETTLE:])
        res.add(name, f"branch {b} burst samples flagged", f"{hit}", f"{np.count_nonzero(burst)}",
                hit == np.count_nonzero(burst))
        res.add(name, f"branch {b} samples off the expected runs", f"{wrong}", "0", wrong == 0)
        res.add(name, f"branch {b} flagged samples zeroed", str(zeroed), "True", zeroed)
        res.add(name, f"branch {b} flagged away from bursts", f"{outside}", "info", True)


def check_quiet(out_dir, res):
    """False runs of a clean low-IF signal at BLANK_FACTOR 8."""
    out, _ = load(out_dir, "quiet")
    symbols = (len(out) - SETTLE) / SYMBOL_SAMPLES
    for b in range(2):
        flags = out[SETTLE:, 3 * b + 2] != 0
        runs = np.count_nonzero(flags[1:] & ~flags[:-1]) + int(flags[0])
        rate = runs / symbols
        res.add("quiet", f"branch {b} false runs per symbol", f"{rate:.3f}", f"<= {FALSE_RUNS_MAX}",
                rate <= FALSE_RUNS_MAX)


def check_lowif(out_dir, res):
    out, _ = load(out_dir, "lowif")
    tail = out[len(out) - 30000:]
    for b in range(2):
        im_zero = np.all(out[:, 3 * b + 1] == 0)
        res.add("lowif", f"branch {b} imaginary part zero", str(im_zero), "True", im_zero)
        dc = np.abs(np.mean(tail[-10000:, 3 * b])) / 16
        res.add("lowif", f"branch {b} residual DC (80 LSB in)", f"{dc:.2f} LSB", "< 2 LSB", dc < 2)


def check_edge(out_dir, res):
    out, _ = load(out_dir, "edge")
    blanked = int(np.count_nonzero(out[:, [2, 5]]))
    res.add("edge", "samples blanked", str(blanked), "0", blanked == 0)
    for b, sign in ((0, 1), (1, -1)):
        kept = int(np.count_nonzero((out[:, 3 * b] == sign * 381 * 16) & (out[:, 3 * b + 2] == 0)))
        res.add("edge", f"branch {b} pulses at the threshold kept", str(kept), str(EDGE_PROBES),
                kept == EDGE_PROBES)


def check_dc_trim(out_dir, res):
    """DC step late in a case: the default gears are at 2^-15 there, DC_TRIM 5 keeps 2^-12.

    27,000 samples after the step the slow loop still holds exp(-27000 / 2^15),
    about 44 % of it, and the fast one 0.1 %. The fast loop's own estimate
    moves by a few LSB with the signal, hence the margin on that side.
    """
    for name, low, high in (("dcslow", 0.3 * DC_STEP, None), ("dcfast", None, 0.1 * DC_STEP)):
        out, adc = load(out_dir, name)
        lag, _ = align(out[:, 0], adc[:, 0], 0)
        # whole generated symbols at least 27,000 samples after the step
        first = -(-(DC_STEP_AT + 27000) // 4096) * 4096 - lag
        last = first + 2 * 4096
        for b in range(2):
            whole = out[first:last, 3 * b] + 1j * out[first:last, 3 * b + 1]
            dc = np.abs(np.mean(whole)) / 16 / np.sqrt(2)
            if high is not None:
                res.add(name, f"branch {b} DC left of a {DC_STEP:.0f} LSB step", f"{dc:.2f} LSB",
                        f"< {high:.0f} LSB", dc < high)
            else:
                res.add(name, f"branch {b} DC left of a {DC_STEP:.0f} LSB step", f"{dc:.2f} LSB",
                        f"> {low:.0f} LSB", dc > low)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out_dir")
    parser.add_argument("case_dir")
    args = parser.parse_args()
    res = Results()
    check_zif(args.out_dir, res)
    check_agc(args.out_dir, res)
    check_runs(args.out_dir, args.case_dir, res, "blank", [(0, 5, 5)])
    check_runs(args.out_dir, args.case_dir, res, "blankif", [(0, 5, 5), (RUN_SWITCH_AT, 2, 7)])
    check_quiet(args.out_dir, res)
    check_lowif(args.out_dir, res)
    check_edge(args.out_dir, res)
    check_dc_trim(args.out_dir, res)
    res.report()
    if res.failed:
        print("check_front: FAIL")
        sys.exit(1)
    print("check_front: PASS")


if __name__ == "__main__":
    main()
