#!/usr/bin/env python3
"""scv_resamp unit tests: stimulus, simulation run and checks against NumPy."""
import argparse
import os
import re
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
TABLES = os.path.join(ROOT, "rtl", "resamp", "scv_resamp_tables_pkg.sv")
RATE_ONE = 1 << 30
RATE_NOMINAL = 2 * RATE_ONE
MU_MASK = RATE_ONE - 1
NCO_W = 24
BAND_EDGE = 0.21


def read_farrow():
    text = open(TABLES).read()
    body = re.search(r"FARROW_COEF = \{(.*?)\};", text, re.S).group(1)
    words = [int(w, 16) for w in re.findall(r"18'h([0-9a-f]+)", body)]
    words = [w - (1 << 18) if w & 0x20000 else w for w in words][::-1]
    return np.array(words, dtype=float).reshape(4, 3) / 65536.0


def farrow_gain(coef, freq, mu):
    """Gain of the interpolator for a tone at freq (cycles per input sample) and delay mu."""
    m = mu - 0.5
    taps = np.arange(6) - 2
    weights = np.zeros(6)
    for i in range(4):
        for k in range(3):
            weights[k] += coef[i][k] * m ** i
            weights[5 - k] += (-1) ** i * coef[i][k] * m ** i
    return np.sum(weights * np.exp(2j * np.pi * freq * (taps - mu)))


def spacing(count, rng):
    """Mostly 23 cycles per input, with bursts at the 16-cycle minimum and one long run of them."""
    gaps = np.full(count, 23, dtype=int)
    if count > 200:
        gaps[100:160] = 16
    for start in range(40, count - 16, 250 + int(rng.integers(0, 80))):
        gaps[start:start + 7] = 16
        gaps[start + 7:start + 14] = 30
    return gaps


class Signal:
    """Sum of complex tones, evaluated at any real time in input samples."""

    def __init__(self, freqs, amps, phases):
        self.freqs = np.asarray(freqs, dtype=float)
        self.amps = np.asarray(amps, dtype=float)
        self.phases = np.asarray(phases, dtype=float)

    def __call__(self, t):
        t = np.asarray(t, dtype=float)[..., None]
        return np.sum(self.amps * np.exp(1j * (2 * np.pi * self.freqs * t + self.phases)), axis=-1)


def nco_schedule(events):
    """Documented timing NCO: returns (input index, mu) for every output, in order.

    A break with enable low restarts the NCO, a reset also returns the rate to 2.0.
    """
    remaining = 1
    mu = 0
    rate = RATE_NOMINAL
    outputs = []
    n = 0
    for kind, value in events:
        if kind == "R":
            rate = value
            continue
        if kind in ("E", "X"):
            remaining = 1
            mu = 0
            rate = RATE_NOMINAL if kind == "X" else rate
            continue
        if remaining == 1:
            outputs.append((n, mu))
            position = mu + rate
            remaining = max(1, position >> 30)
            mu = position & MU_MASK
        else:
            remaining -= 1
        n += 1
    return outputs


def rotation(count, freq):
    phase = (np.arange(count, dtype=np.int64) * freq) % (1 << NCO_W)
    index = phase >> (NCO_W - 12)
    return np.exp(-2j * np.pi * (index + 0.5) / 4096)


def check(condition, message):
    print(("PASS " if condition else "FAIL ") + message)
    return bool(condition)


class Run:
    def __init__(self, args, name):
        self.binary = args.binary
        self.sim_args = args.sim_args.split()
        self.build = os.path.join(args.build, name)
        os.makedirs(self.build, exist_ok=True)
        self.name = name

    def simulate(self, events, x0, x1, gaps, blank=None, derot=0, phase=None):
        stim = os.path.join(self.build, "stim.txt")
        log = os.path.join(self.build, "log.txt")
        if blank is None:
            blank = np.zeros((len(x0), 2), dtype=int)
        if phase is None:
            phase = np.zeros((len(x0), 2), dtype=int)
        n = 0
        with open(stim, "w") as handle:
            handle.write(f"D {derot}\n")
            for kind, value in events:
                if kind in ("R", "D"):
                    handle.write(f"{kind} {value}\n")
                    continue
                if kind in ("E", "X"):
                    handle.write(f"{kind} {value}\n")
                    continue
                handle.write(f"S {gaps[n]} {int(x0[n].real)} {int(x0[n].imag)} {int(x1[n].real)} "
                             f"{int(x1[n].imag)} {blank[n][0]} {blank[n][1]} {phase[n][0]} {phase[n][1]}\n")
                n += 1
        cycles = int(np.sum(gaps)) + 10000 + sum(v for k, v in events if k in ("E", "X"))
        cmd = [self.binary, *self.sim_args, f"+stim={stim}",
               f"+log={log}", f"+watchdog={cycles}"]
        result = subprocess.run(cmd, capture_output=True, text=True)
        sys.stdout.write(result.stdout[-1500:])
        text = result.stdout + result.stderr
        if result.returncode != 0 or "Assertion failed" in text or "%Error" in text:
            sys.stdout.write(result.stderr[-1500:])
            raise AssertionError(f"{self.name}: simulation failed")
        data = np.loadtxt(log, dtype=np.int64, ndmin=2)
        self.segments = list(np.nonzero(data[:, 0] < 0)[0] - np.arange(np.sum(data[:, 0] < 0)))
        data = data[data[:, 0] >= 0]
        values = ((data[:, 2:6] + (1 << 15)) & 0xFFFF) - (1 << 15)
        return {
            "cycle": data[:, 0],
            "index": data[:, 1],
            "y0": values[:, 0] + 1j * values[:, 1],
            "y1": values[:, 2] + 1j * values[:, 3],
            "blank": data[:, 6:8],
            "hit": data[:, 8:10],
            "frac": data[:, 10:12],
            "phase": data[:, 12:20].reshape(-1, 4, 2),
        }


def quantize(values):
    return np.round(values.real) + 1j * np.round(values.imag)


def common_checks(out, schedule):
    ok = check(len(out["index"]) == len(schedule),
               f"output count {len(out['index'])} == {len(schedule)} from the timing NCO")
    ok &= check(np.array_equal(out["index"], np.arange(len(out["index"]))), "RSI counts 0, 1, 2 ...")
    spacing_min = int(np.min(np.diff(out["cycle"]))) if len(out["cycle"]) > 1 else 0
    ok &= check(spacing_min >= 16, f"minimum output spacing {spacing_min} cycles >= 16")
    return ok


def snr_db(measured, expected):
    return 10 * np.log10(np.sum(np.abs(expected) ** 2) / np.sum(np.abs(measured - expected) ** 2))


def test_coeffs(args):
    coef = read_farrow()
    mus = np.linspace(0, 1, 257)
    gains = 20 * np.log10(np.abs([farrow_gain(coef, BAND_EDGE, mu) for mu in mus]))
    ok = check(np.ptp(gains) < 0.1, f"coefficients: band-edge ripple over mu {np.ptp(gains):.4f} dB < 0.1 dB")
    worst = max(np.abs(farrow_gain(coef, f, mu) - 1) for f in np.linspace(0, BAND_EDGE, 22) for mu in mus[::8])
    ok &= check(20 * np.log10(worst) < -50, f"coefficients: worst error vector {20 * np.log10(worst):.1f} dB < -50 dB")
    return ok


def test_band_edge(args):
    rng = np.random.default_rng(21)
    count = 5000
    rate = RATE_NOMINAL + RATE_ONE // 97
    events = [("R", rate)] + [("S", None)] * count
    tone = Signal([BAND_EDGE], [16000.0], [0.4])
    x = quantize(tone(np.arange(count)))
    out = Run(args, "band_edge").simulate(events, x, x, spacing(count, rng))
    schedule = nco_schedule(events)
    ok = common_checks(out, schedule)
    keep = np.array([n >= 8 for n, _ in schedule])
    mus = np.array([mu / RATE_ONE for _, mu in schedule])[keep]
    rot = rotation(len(schedule), 0)[keep]
    gain = np.abs(out["y0"][keep] / rot) / 16000.0
    gain_db = 20 * np.log10(gain)
    bins = np.floor(mus * 20).astype(int)
    ok &= check(len(set(bins)) == 20, f"fractional delay covers {len(set(bins))} of 20 bins")
    ripple = np.ptp(gain_db)
    ok &= check(ripple < 0.1, f"gain at 0.21 fs over the fractional delay: ripple {ripple:.4f} dB < 0.1 dB")
    print(f"     gain {gain_db.min():.4f} .. {gain_db.max():.4f} dB over {keep.sum()} outputs")
    return ok


def band_limited(rng, count):
    freqs = rng.uniform(-0.2, 0.2, 8)
    amps = rng.uniform(1000, 2400, 8)
    phases = rng.uniform(0, 2 * np.pi, 8)
    return Signal(freqs, amps, phases)


def test_fractional_delay(args):
    rng = np.random.default_rng(22)
    count = 6000
    rate = RATE_NOMINAL - int(RATE_NOMINAL * 150e-6)
    events = [("R", rate)] + [("S", None)] * count
    signal0 = band_limited(rng, count)
    signal1 = band_limited(rng, count)
    x0 = quantize(signal0(np.arange(count)))
    x1 = quantize(signal1(np.arange(count)))
    out = Run(args, "fractional_delay").simulate(events, x0, x1, spacing(count, rng))
    schedule = nco_schedule(events)
    ok = common_checks(out, schedule)
    times = np.array([n - 3 + mu / RATE_ONE for n, mu in schedule])
    keep = times >= 3
    rot = rotation(len(schedule), 0)
    for branch, sig in (("y0", signal0), ("y1", signal1)):
        expected = sig(times[keep]) * rot[keep]
        measured = out[branch][:len(times)][keep]
        snr = snr_db(measured, expected)
        peak = np.max(np.abs(measured - expected))
        ok &= check(snr > 50, f"{branch}: interpolation against the band-limited signal, SNR {snr:.1f} dB > 50 dB")
        print(f"     {branch}: largest error {peak:.1f} LSB")
    return ok


def test_rate_steps(args):
    rng = np.random.default_rng(23)
    segments = [RATE_NOMINAL, RATE_NOMINAL + int(RATE_NOMINAL * 200e-6),
                RATE_NOMINAL - int(RATE_NOMINAL * 200e-6), RATE_NOMINAL + int(RATE_NOMINAL * 120e-6)]
    lengths = [3000, 8000, 14000, 4000]
    events = []
    for rate, length in zip(segments, lengths):
        events.append(("R", rate))
        events += [("S", None)] * length
    count = sum(lengths)
    sig = band_limited(rng, count)
    x = quantize(sig(np.arange(count)))
    schedule = nco_schedule(events)
    gaps = spacing(count, rng)
    inputs = np.array([n for n, _ in schedule])
    for n in inputs[1:][np.diff(inputs) == 1]:
        gaps[n - 10:n + 10] = 16
    out = Run(args, "rate_steps").simulate(events, x, x, gaps)
    ok = common_checks(out, schedule)
    inputs = np.array([n for n, _ in schedule])
    extra = int(np.sum(np.diff(inputs) == 1))
    skipped = int(np.sum(np.diff(inputs) == 3))
    ok &= check(extra >= 2 and skipped >= 1, f"{extra} extra outputs one input apart, {skipped} after three inputs")
    pairs = np.diff(inputs) == 1
    if extra:
        gaps = np.diff(out["cycle"][:len(inputs)])[pairs]
        print(f"     extra outputs after {[int(g) for g in gaps]} cycles")
        ok &= check(gaps.min() == 16, f"extra outputs at inputs 16 cycles apart leave {gaps.min()} cycles "
                                      "after the regular one (16 expected)")
    times = inputs - 3 + np.array([mu for _, mu in schedule]) / RATE_ONE
    keep = times >= 3
    expected = sig(times[keep]) * rotation(len(schedule), 0)[keep]
    snr = snr_db(out["y0"][:len(times)][keep], expected)
    ok &= check(snr > 50, f"values across the rate steps, SNR {snr:.1f} dB > 50 dB")
    for rate, length in zip(segments, lengths):
        print(f"     rate {rate / RATE_ONE:.6f}: {length} inputs")
    return ok


def test_derotator(args):
    rng = np.random.default_rng(24)
    count = 4000
    ok = True
    for derot in (0x012345, -0x0A5A5A):
        events = [("S", None)] * count
        x0 = np.full(count, 9000 - 5000j)
        tone = Signal([0.05], [8000.0], [0.0])
        x1 = quantize(tone(np.arange(count)))
        out = Run(args, f"derotator_{derot & 0xFFFFFF:06x}").simulate(events, x0, x1, spacing(count, rng),
                                                                      derot=derot)
        schedule = nco_schedule(events)
        ok &= common_checks(out, schedule)
        rot = rotation(len(schedule), derot)
        keep = np.arange(len(schedule)) >= 8
        expected = x0[0] * rot[keep]
        error = np.max(np.abs(out["y0"][keep] - expected))
        ok &= check(error < 20, f"derot {derot:+d}: constant input against NumPy rotation, max error {error:.1f} LSB < 20")
        y = out["y1"][keep][:1024]
        spectrum = np.abs(np.fft.fft(y * np.hanning(len(y))))
        peak = np.fft.fftfreq(len(y))[np.argmax(spectrum)]
        expected_freq = (2 * 0.05 - derot / 2.0 ** NCO_W + 0.5) % 1.0 - 0.5
        ok &= check(abs(peak - expected_freq) <= 1.0 / len(y),
                    f"derot {derot:+d}: tone moved to {peak:.4f}, expected {expected_freq:.4f} cycles per output")
    return ok


def test_blank(args):
    rng = np.random.default_rng(25)
    count = 600
    events = [("S", None)] * count
    x = quantize(band_limited(rng, count)(np.arange(count)))
    blank = np.zeros((count, 2), dtype=int)
    blank[100:110, 0] = 1
    blank[301, 1] = 1
    out = Run(args, "blank").simulate(events, x, x, spacing(count, rng), blank=blank)
    schedule = nco_schedule(events)
    ok = common_checks(out, schedule)
    expected = np.array([[blank[n - 3][b] | blank[n - 2][b] if n >= 3 else 0 for b in range(2)]
                         for n, _ in schedule])
    mismatches = int(np.sum(out["blank"][:len(expected)] != expected))
    ok &= check(mismatches == 0, f"blank flags from the two centre taps, {mismatches} mismatches")
    return ok


def expected_instants(schedule, blank, phase, derot):
    """Instants that belong to each output, from the output times of the timing NCO.

    Output n interpolates at t_n = n_in - 3 + mu in input samples, and input k is
    reported with the output for which t_n <= k < t_n+1, in slot k - floor(t_n).
    The slot's phase is the input's phase plus the derotator phase of output n.
    """
    count = len(schedule) - 1
    hit = np.zeros((count, 2), dtype=int)
    slot_phase = np.zeros((count, 4, 2), dtype=np.int64)
    frac = np.zeros(count, dtype=int)
    for n in range(count):
        n_in, mu = schedule[n]
        base = n_in - 3
        start = base * RATE_ONE + mu
        stop = (schedule[n + 1][0] - 3) * RATE_ONE + schedule[n + 1][1]
        frac[n] = -((-mu * 32) // RATE_ONE)
        turn = ((n * derot) % (1 << NCO_W)) >> (NCO_W - 16)
        for slot in range(4):
            k = base + slot
            if k < 0 or not (start <= k * RATE_ONE < stop):
                continue
            for b in range(2):
                if blank[k][b]:
                    hit[n, b] |= 1 << slot
                slot_phase[n, slot, b] = (phase[k][b] + turn) % (1 << 16)
    return hit, frac, slot_phase


def test_instants(args):
    """Blanked inputs at +-200 ppm and with the derotator running: slots, fraction and phases."""
    rng = np.random.default_rng(27)
    ppm = int(RATE_NOMINAL * 200e-6)
    segments = [RATE_NOMINAL, RATE_NOMINAL + ppm, RATE_NOMINAL - ppm]
    lengths = [2000, 12000, 12000]
    events = []
    for rate, length in zip(segments, lengths):
        events.append(("R", rate))
        events += [("S", None)] * length
    count = sum(lengths)
    x = quantize(band_limited(rng, count)(np.arange(count)))
    blank = (rng.random((count, 2)) < 0.05).astype(int)
    blank[5000:5040, :] = 1
    phase = rng.integers(0, 1 << 16, size=(count, 2))
    derot = -123457
    gaps = spacing(count, rng)
    schedule = nco_schedule(events)
    inputs = np.array([n for n, _ in schedule])
    for n in inputs[1:][np.diff(inputs) == 1]:
        gaps[n - 10:n + 10] = 16
    out = Run(args, "instants").simulate(events, x, x, gaps, blank=blank, derot=derot, phase=phase)
    ok = common_checks(out, schedule)
    hit, frac, slot_phase = expected_instants(schedule, blank, phase, derot)
    count_out = min(len(hit), len(out["hit"]))
    sizes = np.diff(inputs)
    ok &= check(np.any(sizes == 3) and np.any(sizes == 1), "the rate steps give outputs of one and of three inputs")
    mismatches = int(np.sum(out["hit"][:count_out] != hit[:count_out]))
    ok &= check(mismatches == 0 and hit.sum() > 0,
                f"blanked slots against the output times, {mismatches} mismatches over {count_out} outputs")
    frac_errors = int(np.sum(out["frac"][:count_out, 0] != frac[:count_out])) + \
        int(np.sum(out["frac"][:count_out, 1] != frac[:count_out]))
    ok &= check(frac_errors == 0, f"Farrow fraction rounded up to 1/32, {frac_errors} mismatches")
    phase_errors = 0
    for b in range(2):
        for slot in range(4):
            used = (hit[:count_out, b] >> slot) & 1 == 1
            phase_errors += int(np.sum(out["phase"][:count_out, slot, b][used] != slot_phase[:count_out, slot, b][used]))
    ok &= check(phase_errors == 0, f"phases of the blanked slots, {phase_errors} mismatches")
    reported = sum(bin(int(v)).count("1") for v in hit[:count_out].ravel())
    stop = (inputs[count_out] - 3) * RATE_ONE + schedule[count_out][1]
    inside = int(blank[:-(-stop // RATE_ONE)].sum())
    ok &= check(reported == inside, f"every blanked input reported once, {reported} of {inside}")
    return ok


def test_restart(args):
    rng = np.random.default_rng(26)
    rates = [RATE_NOMINAL + int(RATE_NOMINAL * 100e-6), RATE_NOMINAL - int(RATE_NOMINAL * 180e-6)]
    length = 2000
    parts = [[("R", rates[0])] + [("S", None)] * length,
             [("R", rates[1]), ("E", 150)] + [("S", None)] * length,
             [("X", 90)] + [("S", None)] * length]
    events = [event for part in parts for event in part]
    count = 3 * length
    sig = band_limited(rng, count)
    x = quantize(sig(np.arange(count)))
    gaps = spacing(count, rng)
    gaps[length] = 1
    gaps[2 * length] = 1
    run = Run(args, "restart")
    out = run.simulate(events, x, x, gaps)
    ok = check(len(run.segments) == 2, f"{len(run.segments)} restarts logged")
    bounds = [0] + [int(b) for b in run.segments] + [len(out["index"])]
    # Each segment restarts the NCO; the rate survives enable but not reset
    segment_rates = [rates[0], rates[1], RATE_NOMINAL]
    for part in range(3):
        schedule = nco_schedule([("R", segment_rates[part])] + [("S", None)] * length)
        got = slice(bounds[part], bounds[part + 1])
        count_out = bounds[part + 1] - bounds[part]
        lost = len(schedule) - count_out
        ok &= check(0 <= lost <= 2, f"segment {part}: {count_out} outputs of {len(schedule)}")
        ok &= check(np.array_equal(out["index"][got], np.arange(count_out)), f"segment {part}: RSI restarts at 0")
        times = np.array([n - 3 + mu / RATE_ONE for n, mu in schedule])[:count_out]
        keep = times >= 3
        expected = sig(times[keep] + part * length)
        snr = snr_db(out["y0"][got][keep], expected * rotation(count_out, 0)[keep])
        ok &= check(snr > 50, f"segment {part}: values after the restart, SNR {snr:.1f} dB > 50 dB")
    return ok


def test_chain(args):
    """Two r2c branches into the resampler, connected as at the top level."""
    rng = np.random.default_rng(27)
    count = 30000
    fs_adc = 128.0 / 7.0
    n = np.arange(count)
    tones = [(1.0, 6000.0), (-2.0, 4000.0)]
    x = [quantize(amp * np.exp(2j * np.pi * freq / fs_adc * n + 0.2j)) for freq, amp in tones]
    gaps = spacing(count, rng)
    build = os.path.join(args.build, "chain")
    os.makedirs(build, exist_ok=True)
    stim = os.path.join(build, "stim.txt")
    log = os.path.join(build, "log.txt")
    with open(stim, "w") as handle:
        for k in range(count):
            handle.write(f"{gaps[k]} {int(x[0][k].real)} {int(x[0][k].imag)} "
                         f"{int(x[1][k].real)} {int(x[1][k].imag)}\n")
    cmd = [args.chain_binary, *args.sim_args.split(), f"+stim={stim}", f"+log={log}",
           f"+watchdog={int(np.sum(gaps)) + 10000}"]
    result = subprocess.run(cmd, capture_output=True, text=True)
    sys.stdout.write(result.stdout[-800:])
    text = result.stdout + result.stderr
    if result.returncode != 0 or "Assertion failed" in text or "%Error" in text:
        sys.stdout.write(result.stderr[-1500:])
        raise AssertionError("chain: simulation failed")
    data = np.loadtxt(log, dtype=np.int64, ndmin=2)
    values = ((data[:, 2:6] + (1 << 15)) & 0xFFFF) - (1 << 15)
    ok = check(abs(len(data) - count // 2) <= 4, f"{len(data)} outputs for {count} ADC samples at rate 2.0")
    ok &= check(np.array_equal(data[:, 1], np.arange(len(data))), "RSI counts 0, 1, 2 ...")
    ok &= check(np.min(np.diff(data[:, 0])) >= 16, f"minimum output spacing {np.min(np.diff(data[:, 0]))} cycles >= 16")
    fs_out = fs_adc / 2
    for branch, (freq, _) in enumerate(tones):
        y = values[-4096:, 2 * branch] + 1j * values[-4096:, 2 * branch + 1]
        spectrum = np.abs(np.fft.fft(y * np.blackman(len(y)))) ** 2
        freqs = np.fft.fftfreq(len(y), 1 / fs_out)
        peak = freqs[np.argmax(spectrum)]
        wanted = np.abs(freqs - freq) < 0.02
        spur = 10 * np.log10(spectrum[~wanted].max() / spectrum[wanted].max())
        ok &= check(abs(peak - freq) < 0.01, f"branch {branch}: tone at {peak:+.3f} MHz, sent {freq:+.3f} MHz")
        ok &= check(spur < -50, f"branch {branch}: largest other product {spur:.1f} dB < -50 dB")
    return ok


TESTS = {
    "coeffs": test_coeffs,
    "band_edge": test_band_edge,
    "fractional_delay": test_fractional_delay,
    "rate_steps": test_rate_steps,
    "derotator": test_derotator,
    "blank": test_blank,
    "restart": test_restart,
    "chain": test_chain,
    "instants": test_instants,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--chain-binary", required=True)
    parser.add_argument("--sim-args", default="+verilator+rand+reset+2 +verilator+seed+1")
    parser.add_argument("tests", nargs="*", default=list(TESTS))
    args = parser.parse_args()
    failed = []
    for name in args.tests:
        print(f"--- resamp_{name}")
        try:
            passed = TESTS[name](args)
        except AssertionError as error:
            print(f"FAIL {error}")
            passed = False
        if not passed:
            failed.append(name)
    print("resamp tests: " + ("all passed" if not failed else "failed: " + " ".join(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
