#!/usr/bin/env python3
"""Stimulus for the front unit test: baseband signals seen by the tuner model."""
import argparse
import os

import numpy as np

SUBSCALE = 16  # stimulus is written in 1/16 ADC LSB at tuner word 2048
EDGE_PROBES = 8
EDGE_SPACING = 4096
IQ_GAIN_MAX = 10 ** (1 / 20)  # Q arm gain error, +1 dB
IQ_PHASE_MAX = 5.0  # Q arm phase error in degrees
DC_STEP_AT = 50000
DC_STEP = 100.0  # ADC LSB on each component
REENABLE_AT = 30000
REENABLE_GAP = 2000
BURST_LENGTH = 20
BURST_SPACING = 2100
BURST_LEVEL = 10.0  # 20 dB above the signal's RMS
RUN_SWITCH_AT = 21000
QUIET_SPAN = 16


def ofdm_like(rng, length, n=4096, used=1705, centre=True):
    """Random QPSK on `used` carriers around DC at twice the OFDM rate, unit power."""
    out = []
    while sum(len(x) for x in out) < length:
        spectrum = np.zeros(n, complex)
        bins = (np.arange(used) - (used - 1) // 2) % n
        spectrum[bins] = rng.choice([-1, 1], used) + 1j * rng.choice([-1, 1], used)
        if not centre:
            spectrum[0] = 0
        out.append(np.fft.ifft(spectrum))
    x = np.concatenate(out)[:length]
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def iq_imbalance(x, gain, phase_deg):
    """Q arm with a gain error and a phase error, so I leaks into Q."""
    phi = np.deg2rad(phase_deg)
    return x.real + 1j * gain * (np.sin(phi) * x.real + np.cos(phi) * x.imag)


def noise_bursts(rng, branches, rms, first, length, zif):
    """Gaussian bursts at +20 dB whose two first and two last samples sit at the burst level.

    The signal around each burst is limited to twice its RMS, so only the burst
    can start or extend a run there. Returns the burst starts.
    """
    starts = list(range(first, length - 100, BURST_SPACING))
    for start in starts:
        for b in range(len(branches)):
            x = branches[b]
            near = slice(start - QUIET_SPAN, start + BURST_LENGTH + QUIET_SPAN)
            loud = np.abs(x[near]) > 2 * rms
            x[near][loud] *= 2 * rms / np.abs(x[near][loud])
            if zif:
                burst = (rng.standard_normal(BURST_LENGTH) + 1j * rng.standard_normal(BURST_LENGTH)) / np.sqrt(2)
                edge = np.exp(2j * np.pi * rng.random(4))
            else:
                burst = rng.standard_normal(BURST_LENGTH) + 0j
                edge = rng.choice([-1.0, 1.0], 4) + 0j
            burst[[0, 1, -2, -1]] = edge
            x[start:start + BURST_LENGTH] = BURST_LEVEL * rms * burst
    return np.array(starts)


def write_case(path, header, branches, impulses=None, runs=(5, 5, -1, 5, 5)):
    """Header as below, then blank_pre blank_post switch_at switch_pre switch_post."""
    with open(path, "w") as f:
        f.write(" ".join(str(v) for v in list(header) + list(runs)) + "\n")
        length = len(branches[0])
        for i in range(length):
            words = []
            for b in range(2):
                v = branches[b][i] * SUBSCALE
                words += [int(np.round(v.real)), int(np.round(v.imag))]
            f.write(" ".join(str(w) for w in words) + "\n")
    if impulses is not None:
        np.save(path.replace(".txt", "_impulses.npy"), impulses)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    cases = []

    # Header: name zif iq_enable blank_enable blank_factor agc_target agc_shift
    #         dc_i dc_q adc_reset_at adc_reset_len core_reset_at length dc_trim
    #         disable_at disable_len

    # Zero IF with DC offsets and I/Q imbalance at the corners of the corrected
    # range (+-1 dB, +-5 degrees), at the AGC target. The centre carrier is left
    # empty so that the residual offset can be seen.
    length = 90000
    target = 0x40
    rms = target * 8 / np.sqrt(0.5)
    branches = [iq_imbalance(ofdm_like(rng, length, centre=False), IQ_GAIN_MAX, IQ_PHASE_MAX) * rms,
                iq_imbalance(ofdm_like(rng, length, centre=False), 1 / IQ_GAIN_MAX, -IQ_PHASE_MAX) * rms]
    path = os.path.join(args.out, "case_zif.txt")
    write_case(path, ["zif", 1, 1, 0, 8, target, 6, 60, -45, -1, 0, -1, length, 0, -1, 0], branches)
    cases.append(path)

    # AGC steps: -20 dB, +25 dB with clipping, +60 dB beyond the gain range, 0 dB
    length = 80000
    level_db = np.concatenate([np.full(20000, -20.0), np.full(20000, 25.0),
                               np.full(20000, 60.0), np.full(20000, 0.0)])
    scale = rms * 10 ** (level_db / 20)
    branches = [ofdm_like(rng, length) * scale, ofdm_like(rng, length) * scale * 0.9]
    path = os.path.join(args.out, "case_agc.txt")
    write_case(path, ["agc", 1, 0, 0, 8, target, 6, 0, 0, -1, 0, -1, length, 0, -1, 0], branches)
    cases.append(path)

    # Noise bursts of 20 samples at +20 dB, blanker on, lower target for
    # headroom. The zero-IF case keeps the reset run counts, and the low-IF
    # case changes them half-way.
    length = 40000
    target = 0x20
    rms = target * 8 / np.sqrt(0.5)
    branches = [ofdm_like(rng, length, centre=False) * rms,
                ofdm_like(rng, length, centre=False) * rms]
    starts = noise_bursts(rng, branches, rms, 3000, length, zif=True)
    path = os.path.join(args.out, "case_blank.txt")
    write_case(path, ["blank", 1, 0, 1, 8, target, 6, 0, 0, -1, 0, -1, length, 0, -1, 0], branches,
               starts)
    cases.append(path)

    t = np.arange(length)
    carrier = np.exp(2j * np.pi * 0.25 * t)
    rms = target * 8 * np.sqrt(2)
    branches = [np.real(ofdm_like(rng, length) * carrier) * rms + 0j,
                np.real(ofdm_like(rng, length) * carrier) * rms + 0j]
    starts = noise_bursts(rng, branches, rms / np.sqrt(2), 3000, length, zif=False)
    path = os.path.join(args.out, "case_blankif.txt")
    write_case(path, ["blankif", 0, 0, 1, 8, target, 6, 0, 0, -1, 0, -1, length, 0, -1, 0], branches,
               starts, runs=(5, 5, RUN_SWITCH_AT, 2, 7))
    cases.append(path)

    # Clean low IF with the blanker on, for the false-run rate
    length = 60000
    carrier = np.exp(2j * np.pi * 0.25 * np.arange(length))
    branches = [np.real(ofdm_like(rng, length) * carrier) * rms + 0j for _ in range(2)]
    path = os.path.join(args.out, "case_quiet.txt")
    write_case(path, ["quiet", 0, 0, 1, 8, target, 6, 0, 0, -1, 0, -1, length, 0, -1, 0], branches)
    cases.append(path)

    # Real low IF at fs/4 with a DC offset on I
    length = 90000
    target = 0x40
    t = np.arange(length)
    carrier = np.exp(2j * np.pi * 0.25 * t)
    branches = [np.real(ofdm_like(rng, length) * carrier) * target * 8 * np.sqrt(2) + 0j,
                np.real(ofdm_like(rng, length) * carrier) * target * 8 * np.sqrt(2) + 0j]
    # Loud garbage on Q, often at full scale, which must be ignored at low IF
    for b in range(2):
        branches[b] = branches[b] + 1j * rng.normal(0, 1200, length)
    path = os.path.join(args.out, "case_lowif.txt")
    write_case(path, ["lowif", 0, 1, 0, 8, target, 6, 80, 0, -1, 0, -1, length, 0, -1, 0], branches)
    cases.append(path)

    # ADC reset alone, ADC held in reset, then a processing reset
    length = 30000
    branches = [ofdm_like(rng, length) * rms, ofdm_like(rng, length) * rms]
    path = os.path.join(args.out, "case_reset.txt")
    write_case(path, ["reset", 1, 0, 0, 8, target, 6, 0, 0, 8000, 2, 22000, length, 0, -1, 0], branches)
    cases.append(path)

    # Real input whose magnitude sits on the blanker threshold. A steady level of
    # 254 LSB sets the envelope, and every 4096 samples a pair at 1.5 times
    # that level (381 LSB) meets the threshold with BLANK_FACTOR 3 exactly.
    # The pairs cancel, so the DC estimate stays at zero, and the slow AGC
    # keeps the tuner word, and so the ADC words, where they are.
    length = 20000 + EDGE_PROBES * EDGE_SPACING
    level = np.where(np.arange(length) % 2 == 0, 254.0, -254.0)
    for probe in range(EDGE_PROBES):
        start = 20000 + probe * EDGE_SPACING
        level[start:start + 2] = [381.0, -381.0]
    branches = [level + 0j, -level + 0j]
    path = os.path.join(args.out, "case_edge.txt")
    write_case(path, ["edge", 0, 0, 1, 3, 0x20, 15, 0, 0, -1, 0, -1, length, 0, -1, 0], branches)
    cases.append(path)

    # A DC step of 100 LSB on both components at sample 50000, once with the
    # default gears and once with DC_TRIM 5, which keeps the loop at 2^-12
    length = 90000
    target = 0x40
    rms = target * 8
    step = np.where(np.arange(length) >= DC_STEP_AT, DC_STEP * (1 + 1j), 0)
    for name, trim in (("dcslow", 0), ("dcfast", 5)):
        branches = [ofdm_like(rng, length, centre=False) * rms + step,
                    ofdm_like(rng, length, centre=False) * rms + step]
        path = os.path.join(args.out, f"case_{name}.txt")
        write_case(path, [name, 1, 0, 0, 8, target, 6, 0, 0, -1, 0, -1, length, trim, -1, 0], branches)
        cases.append(path)

    # Settled at the target, then disabled while the level rises by 2 dB. The
    # enable that follows must leave the hold band, so the first block moves
    # the word.
    length = REENABLE_AT + REENABLE_GAP + 20000
    target = 0x40
    rms = target * 8 / np.sqrt(0.5)
    level = np.where(np.arange(length) >= REENABLE_AT, 10 ** (2 / 20), 1.0)
    branches = [ofdm_like(rng, length) * rms * level, ofdm_like(rng, length) * rms * level]
    path = os.path.join(args.out, "case_reenable.txt")
    write_case(path, ["reenable", 1, 0, 0, 8, target, 6, 0, 0, -1, 0, -1, length, 0,
                      REENABLE_AT, REENABLE_GAP], branches)
    cases.append(path)

    with open(os.path.join(args.out, "cases.txt"), "w") as f:
        f.write("\n".join(cases) + "\n")


if __name__ == "__main__":
    main()
