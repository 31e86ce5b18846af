#!/usr/bin/env python3
"""Blanker run rule on the ADC words of the 2K impulse cases and of the same cases without impulses."""
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from scv_model import cases, gen, tuner  # noqa: E402

SYMBOL_SAMPLES = 5120
SETTLE = 5000  # the envelope settles on the signal after the lead


def adc_words(name, impulses):
    case = copy.deepcopy(cases.CASES[name])
    if not impulses:
        case["channel"].pop("impulse")
    rf, genie, _, _, _, _, spec = gen.synthesize(case, 1)
    agc = gen.ideal_gain(rf, case["config"]["agc_target"])
    adc_i, adc_q = tuner.drive(rf, agc, np.zeros(len(rf), dtype=np.int64), spec["zero_if"])
    magnitude = np.abs(adc_i) + (np.abs(adc_q) if spec["zero_if"] else 0)
    return magnitude.astype(float), genie, case["config"]["agc_target"]


def over_threshold(magnitude, target, factor):
    """Samples above factor/2 times the tracked mean magnitude, in ADC LSB."""
    envelope = target * 8.0
    over = np.zeros(len(magnitude), bool)
    for n, m in enumerate(magnitude):
        threshold = max(envelope * factor / 2, 4.0)
        over[n] = m > threshold
        envelope += (min(m, threshold) - envelope) / 1024
    return over


def blank_runs(over, span, pre, post):
    ahead = np.zeros(len(over), bool)
    for k in range(1, span + 1):
        ahead[:-k] |= over[k:]
    blanked = np.zeros(len(over), bool)
    last = None
    for n in np.flatnonzero(over):
        if span == 0 or ahead[n] or (last is not None and n - last <= post):
            blanked[max(0, n - pre):n + post + 1] = True
            last = n
    return blanked


def main():
    factor, pre, post = 8, 5, 5
    print(f"BLANK_FACTOR {factor}, BLANK_PRE {pre}, BLANK_POST {post}, both branches")
    print("input    span  bursts whole  burst samples missed  mean run  false runs per symbol")
    for name, label in (("impulse_2k", "zero IF"), ("impulse_lowif_2k", "low IF")):
        burst_data = []
        clean_data = []
        for b in range(2):
            for impulses, store in ((True, burst_data), (False, clean_data)):
                magnitude, genie, target = adc_words(name, impulses)
                store.append((over_threshold(magnitude[:, b], target, factor), genie))
        for span in (0, 1, 2, 3):
            whole = bursts = missed = 0
            lengths = []
            for over, genie in burst_data:
                blanked = blank_runs(over, span, pre, post)
                size = genie["impulse_length"]
                for at in genie["impulses"]:
                    inside = blanked[at:at + size]
                    bursts += 1
                    whole += inside.all()
                    missed += size - np.count_nonzero(inside)
                    lo, hi = at, at + size
                    while lo > 0 and blanked[lo - 1]:
                        lo -= 1
                    while hi < len(blanked) and blanked[hi]:
                        hi += 1
                    lengths.append(hi - lo)
            runs = symbols = 0
            for over, _ in clean_data:
                blanked = blank_runs(over, span, pre, post)[SETTLE:]
                runs += np.count_nonzero(blanked[1:] & ~blanked[:-1])
                symbols += len(blanked) / SYMBOL_SAMPLES
            rule = "none" if span == 0 else str(span)
            print(f"{label:8s} {rule:>4s}  {whole:3d} of {bursts:3d}  {missed:20d}  {np.mean(lengths):8.1f}"
                  f"  {runs / symbols:21.3f}")


if __name__ == "__main__":
    main()
