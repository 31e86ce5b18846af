#!/usr/bin/env python3
"""scv_r2c unit tests: stimulus, simulation run and checks against NumPy and SciPy."""
import argparse
import os
import subprocess
import sys

import numpy as np
from scipy import signal

import r2c_model as model

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
TABLES = os.path.join(ROOT, "rtl", "r2c", "scv_r2c_tables_pkg.sv")
FS = model.FS_MHZ
NCO_LSB_MHZ = FS / (1 << model.NCO_W)
LEVEL_TARGET = 3268
# Output m is centred on ADC sample m - BLANK_DELAY: half of the 87-tap halfband
# and of the 137-tap channel filter, less one because the halfband keeps odd samples
BLANK_DELAY = (87 - 1) // 2 + (137 - 1) // 2 - 1
PHASE_W = 16
RESAMPLED_MHZ = FS / 2


def spacing(count, rng):
    """Mostly the ADC rate of 23 cycles, with bursts at the 16-cycle minimum.

    The first burst is 16 samples long, a full crossing FIFO emptied at the
    fastest pop rate, and later ones are shorter. Each is followed by slow
    samples, so the average stays at 23 cycles.
    """
    gaps = np.full(count, 23, dtype=int)
    if count > 120:
        gaps[60:76] = 16
        gaps[76:92] = 30
    for start in range(150, count - 16, 300 + int(rng.integers(0, 100))):
        gaps[start:start + 7] = 16
        gaps[start + 7:start + 14] = 30
    return gaps


def band_noise(count, sigma, rng, edge_mhz=3.7):
    taps = signal.firwin(255, edge_mhz, fs=FS)
    raw = rng.standard_normal(count + 600) + 1j * rng.standard_normal(count + 600)
    data = signal.lfilter(taps, 1.0, raw)[600:]
    return data * sigma / np.sqrt(np.mean(np.abs(data) ** 2) / 2)


class Run:
    last = None

    def __init__(self, args, name):
        Run.last = self
        self.binary = args.binary
        self.sim_args = args.sim_args.split()
        self.build = os.path.join(args.build, name)
        os.makedirs(self.build, exist_ok=True)
        self.name = name

    def simulate(self, re, im, blank, gaps, zif=1, notch=0, nco=0, breaks=(), plusargs=()):
        """breaks: (sample index, "E" or "X", cycles) to drop enable or reset before that sample."""
        stim = os.path.join(self.build, "stim.txt")
        log = os.path.join(self.build, "log.txt")
        pending = sorted(breaks)
        with open(stim, "w") as handle:
            for n, (gap, a, b, c) in enumerate(zip(gaps, re, im, blank)):
                while pending and pending[0][0] == n:
                    handle.write(f"{pending[0][1]} {pending[0][2]}\n")
                    pending.pop(0)
                handle.write(f"S {int(gap)} {int(a)} {int(b)} {int(c)}\n")
        cycles = int(np.sum(gaps)) + 5000 + sum(b[2] for b in breaks)
        cmd = [self.binary, *self.sim_args, f"+stim={stim}",
               f"+log={log}", f"+zif={zif}", f"+notch={notch}", f"+nco={nco}",
               f"+watchdog={cycles}", *plusargs]
        result = subprocess.run(cmd, capture_output=True, text=True)
        sys.stdout.write(result.stdout[-2000:])
        if result.returncode != 0 or "Assertion failed" in result.stdout + result.stderr \
                or "%Error" in result.stdout + result.stderr:
            sys.stdout.write(result.stderr[-2000:])
            raise AssertionError(f"{self.name}: simulation failed")
        streams = {"C": [], "N": [], "O": [], "T": [], "B": []}
        self.reports = []
        locked = None
        self.segments = []
        self.lock_changes = []
        with open(log) as handle:
            for line in handle:
                fields = line.split()
                if fields[0] == "L":
                    locked = int(fields[1])
                elif fields[0] == "K":
                    self.lock_changes.append((len(streams["C"]), int(fields[1])))
                elif fields[0] == "R":
                    self.reports.append([int(v) for v in fields[1:]])
                elif fields[0] == "M":
                    self.segments.append({key: len(value) for key, value in streams.items()})
                else:
                    streams[fields[0]].append([int(v) for v in fields[1:]])
        out = {}
        for key, value in streams.items():
            data = np.array(value, dtype=np.int64).reshape(-1, 3)
            if key not in ("T", "B"):
                data[:, :2] = ((data[:, :2] + (1 << 15)) & 0xFFFF) - (1 << 15)
            out[key] = data
        return out, locked


def check(condition, message):
    print(("PASS " if condition else "FAIL ") + message)
    return bool(condition)


def response_db(taps, freqs, fs):
    _, h = signal.freqz(taps, worN=freqs, fs=fs)
    return 20 * np.log10(np.maximum(np.abs(h), 1e-12))


def test_coeffs(args):
    tables = model.read_tables(TABLES)
    hb = model.halfband_taps(tables) / 2.0 ** model.COEF_FRAC
    ch = model.channel_taps(tables) / 2.0 ** model.COEF_FRAC
    ok = True

    freqs = np.linspace(0, FS / 2, 8001)
    hb_db = response_db(hb, freqs, FS)
    hb_pass = hb_db[freqs <= 4.19]
    hb_stop = hb_db[freqs >= FS / 2 - 4.19]
    ok &= check(np.ptp(hb_pass) < 0.05, f"halfband passband ripple {np.ptp(hb_pass):.4f} dB < 0.05 dB")
    ok &= check(hb_stop.max() < -60, f"halfband stopband {hb_stop.max():.1f} dB < -60 dB")

    ch_db = response_db(ch / 2.0, freqs, FS)
    ch_pass = ch_db[freqs <= 3.81]
    ch_stop = ch_db[freqs >= 4.19]
    ok &= check(np.ptp(ch_pass) < 0.2, f"channel passband ripple {np.ptp(ch_pass):.4f} dB < 0.2 dB")
    ok &= check(ch_stop.max() < -60, f"channel stopband {ch_stop.max():.1f} dB < -60 dB")

    # Cascade as seen from the ADC: halfband, fold by decimation, channel filter
    worst = -200.0
    for f_in in np.linspace(4.19, FS / 2, 400):
        gain_hb = np.abs(signal.freqz(hb, worN=[f_in], fs=FS)[1][0])
        f_fold = f_in if f_in <= FS / 4 else f_in - FS / 2
        gain_ch = np.abs(signal.freqz(ch / 2.0, worN=[abs(f_fold)], fs=FS)[1][0])
        worst = max(worst, 20 * np.log10(gain_hb * gain_ch + 1e-12))
    ok &= check(worst < -60, f"cascade rejection from 4.19 MHz {worst:.1f} dB < -60 dB")
    return ok


def compare_exact(run_out, tables, re, im, zif, nco, blank=None):
    ok = True
    exact_re, exact_im = model.chain_exact(tables, re, im, zif, nco)
    chan = run_out["C"]
    ok &= check(len(chan) == len(exact_re), f"channel outputs {len(chan)} == {len(exact_re)}")
    count = min(len(chan), len(exact_re))
    err = max(np.max(np.abs(chan[:count, 0] - exact_re[:count])),
              np.max(np.abs(chan[:count, 1] - exact_im[:count])))
    ok &= check(err <= 1, f"bit-exact model, max error {err} LSB <= 1")
    ref = model.chain_float(tables, re, im, zif, nco)
    ferr = max(np.max(np.abs(chan[:count, 0] - ref.real[:count])),
               np.max(np.abs(chan[:count, 1] - ref.imag[:count])))
    ok &= check(ferr <= 3.0, f"scipy.signal.lfilter, max error {ferr:.2f} LSB <= 3")
    if blank is not None:
        expected = model.blank_chain(blank)[:count]
        mismatches = int(np.sum(chan[:count, 2].astype(bool) != expected))
        ok &= check(mismatches == 0, f"blank flags, {mismatches} mismatches")
    return ok


def test_impulse(args):
    rng = np.random.default_rng(11)
    count = 700
    re = np.zeros(count, dtype=int)
    im = np.zeros(count, dtype=int)
    blank = np.zeros(count, dtype=int)
    re[5] = 12000
    im[201] = -9000
    re[402] = 7000
    im[402] = 7000
    blank[300:305] = 1
    blank[551] = 1
    out, _ = Run(args, "impulse").simulate(re, im, blank, spacing(count, rng), notch=1)
    ok = compare_exact(out, model.read_tables(TABLES), re, im, 1, 0, blank)
    ok &= check(len(out["O"]) == len(out["C"]), "every filter output leaves through notches and level")
    ok &= check_output_flags(out, blank, 1, 0)
    return ok


def check_output_flags(out, blank, zif, nco):
    """Output m carries the flag and the NCO phase of ADC sample m - BLANK_DELAY."""
    count = len(out["B"])
    source = np.arange(count) - BLANK_DELAY
    inside = source >= 0
    expected_blank = np.zeros(count, dtype=int)
    expected_blank[inside] = np.asarray(blank)[source[inside]]
    expected_phase = np.zeros(count, dtype=np.int64)
    phases = model.nco_phases(int(source.max()) + 1, zif, nco) >> (model.NCO_W - PHASE_W)
    expected_phase[inside] = phases[source[inside]]
    flag_errors = int(np.sum(out["B"][:, 0] != expected_blank))
    ok = check(flag_errors == 0 and expected_blank.sum() > 0,
               f"output flags are the ADC flags {BLANK_DELAY} samples earlier, {flag_errors} mismatches"
               f" over {int(expected_blank.sum())} blanked")
    phase_errors = int(np.sum(out["B"][inside, 1] != expected_phase[inside]))
    ok &= check(phase_errors == 0, f"output phases are the NCO phases of those samples, {phase_errors} mismatches")
    return ok


def test_blank_lowif(args):
    rng = np.random.default_rng(21)
    count = 3000
    n = np.arange(count)
    nco = int(round(-0.37 / NCO_LSB_MHZ))
    re = np.round(3000 * np.cos(2 * np.pi * (FS / 4 + 0.6) / FS * n)).astype(int)
    im = np.zeros(count, dtype=int)
    blank = (rng.random(count) < 0.03).astype(int)
    blank[1000:1040] = 1
    out, _ = Run(args, "blank_lowif").simulate(re, im, blank, spacing(count, rng), zif=0, nco=nco)
    return check_output_flags(out, blank, 0, nco)


def test_tone(args):
    rng = np.random.default_rng(12)
    count = 6000
    nco = int(round(0.1 / NCO_LSB_MHZ))
    n = np.arange(count)
    f_if = FS / 4 + 0.1 + 1.2
    re = np.round(8000 * np.cos(2 * np.pi * f_if / FS * n + 0.3)).astype(int)
    im = np.zeros(count, dtype=int)
    out, _ = Run(args, "tone").simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng),
                                         zif=0, nco=nco)
    ok = compare_exact(out, model.read_tables(TABLES), re, im, 0, nco)
    y = out["C"][2000:, 0] + 1j * out["C"][2000:, 1]
    tone = np.exp(-2j * np.pi * 1.2 / FS * np.arange(2000, 2000 + len(y)))
    amplitude = np.abs(np.mean(y * tone[:len(y)]))
    # half of the real tone lands at +1.2 MHz, and the mixer halves it again
    ok &= check(abs(amplitude - 2000) < 20, f"low-IF tone at 1.2 MHz, amplitude {amplitude:.1f} ~ 2000")
    return ok


def test_stopband(args):
    rng = np.random.default_rng(13)
    count = 12000
    n = np.arange(count)
    tones = [1.5, 4.3, -4.6, 5.0, -6.5, 8.0]
    data = sum(3000 * np.exp(2j * np.pi * f / FS * n + 1j * k) for k, f in enumerate(tones))
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, _ = Run(args, "stopband").simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng))
    ok = compare_exact(out, model.read_tables(TABLES), re, im, 1, 0)
    y = out["C"][1000:1000 + 8192, 0] + 1j * out["C"][1000:1000 + 8192, 1]
    spectrum = np.abs(np.fft.fft(y * signal.windows.blackmanharris(len(y)))) ** 2
    freqs = np.fft.fftfreq(len(y), 1 / FS)
    wanted = np.abs(freqs - 1.5) < 0.05
    level = 10 * np.log10(spectrum[wanted].max())
    stray = 10 * np.log10(spectrum[~wanted].max()) - level
    ok &= check(stray < -60, f"largest stopband product {stray:.1f} dB < -60 dB")
    return ok


def cw_power(samples, freq_mhz, start):
    y = samples[:, 0] + 1j * samples[:, 1]
    ref = np.exp(-2j * np.pi * freq_mhz / FS * np.arange(start, start + len(y)))
    return np.abs(np.mean(y * ref)) ** 2


def notch_residual(out, wanted, start, stop):
    """Notch output minus the wanted signal through the same notch, using the logged angles.

    What is left is the CW that got through, including any spread by the angle jitter.
    """
    tables = model.read_tables(TABLES)
    clean = model.chain_float(tables, wanted.real, wanted.imag, 1, 0)
    theta = out["T"][:len(clean), 0].astype(float)
    a = np.exp(2j * np.pi * theta / 2.0 ** model.NCO_W)
    rho = 1.0 - 2.0 ** -8
    notched = np.zeros(len(clean), dtype=complex)
    prev_x = 0.0
    prev_e = 0.0
    for k in range(len(clean)):
        notched[k] = clean[k] - a[k] * (prev_x - rho * prev_e)
        prev_x = clean[k]
        prev_e = notched[k]
    y = out["N"][start:stop, 0] + 1j * out["N"][start:stop, 1]
    return y - notched[start:stop]


def test_notch(args):
    rng = np.random.default_rng(14)
    count = 30000
    sigma = 1000.0
    wanted = band_noise(count, sigma, rng)
    cw_amp = np.sqrt(10 * 2 * sigma ** 2)
    cw_freq = 1.3
    n = np.arange(count)
    data = wanted + cw_amp * np.exp(2j * np.pi * cw_freq / FS * n + 0.7j)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, locked = Run(args, "notch").simulate(re, im, np.zeros(count, dtype=int),
                                              spacing(count, rng), notch=1)
    ok = check(locked == 1, f"notch_locked = {locked:03b}, expected 001")
    start = 20000
    before = cw_power(out["C"][start:count], cw_freq, start)
    after = cw_power(out["N"][start:count], cw_freq, start)
    suppression = 10 * np.log10(before / max(after, 1e-9))
    ok &= check(suppression >= 30, f"CW 10 dB above the signal suppressed by {suppression:.1f} dB >= 30 dB")
    residual = notch_residual(out, wanted, start, count)
    total = 10 * np.log10(before / np.mean(np.abs(residual) ** 2))
    ok &= check(total >= 30, f"all CW power left after the notch, jitter included, {total:.1f} dB below the CW >= 30 dB")
    ok &= check_report(Run.last, [cw_freq])
    return ok


def check_report(run, freqs_mhz):
    """Locked notches report the CW frequency at the resampled rate and the pole radius."""
    ok = check(len(run.reports) == 3, f"{len(run.reports)} notch reports, expected 3")
    for k, (locked, freq, radius) in enumerate(run.reports):
        freq = (freq + 2 ** (model.NCO_W - 1)) % 2 ** model.NCO_W - 2 ** (model.NCO_W - 1)
        if k < len(freqs_mhz):
            expected = freqs_mhz[k] / RESAMPLED_MHZ * 2 ** model.NCO_W
            error_hz = (freq - expected) / 2 ** model.NCO_W * RESAMPLED_MHZ * 1e6
            ok &= check(locked == 1 and abs(error_hz) < 1000,
                        f"notch {k} reports {freq / 2 ** model.NCO_W * RESAMPLED_MHZ:.5f} MHz for a CW at"
                        f" {freqs_mhz[k]} MHz, error {error_hz:.1f} Hz < 1 kHz")
            pole = 1.0 - 2.0 ** -8
            ok &= check(radius == round(pole * 2 ** 16), f"notch {k} radius {radius} == {round(pole * 2 ** 16)}")
        else:
            ok &= check(locked == 0, f"notch {k} reports unlocked")
    return ok


def test_notch_idle(args):
    rng = np.random.default_rng(15)
    count = 15000
    data = band_noise(count, 1500.0, rng)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    run = Run(args, "notch_idle")
    out, locked = run.simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng), notch=1)
    ok = check(locked == 0 and not run.lock_changes,
               f"no CW, notch_locked = {locked:03b} at the end and {len(run.lock_changes)} changes, expected none")
    count_out = min(len(out["C"]), len(out["N"]))
    same = np.array_equal(out["C"][:count_out, :2], out["N"][:count_out, :2])
    ok &= check(same, "unlocked notches pass the samples unchanged")
    return ok


def test_level(args):
    rng = np.random.default_rng(16)
    count = 60000
    data = band_noise(count, 300.0, rng)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, _ = Run(args, "level").simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng))
    tail = out["O"][-10000:, :2]
    level = np.mean(np.abs(tail[:, 0]) + np.abs(tail[:, 1]))
    ok = check(abs(level / LEVEL_TARGET - 1) < 0.05,
               f"output level {level:.0f}, target {LEVEL_TARGET} within 5 %")
    ok &= check(len(out["O"]) == len(out["C"]), f"outputs {len(out['O'])} == filter outputs {len(out['C'])}")
    return ok


def test_restart(args):
    rng = np.random.default_rng(17)
    count = 3000
    data = band_noise(count, 2000.0, rng) + 3000 * np.exp(2j * np.pi * 0.7 / FS * np.arange(count))
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    gaps = spacing(count, rng)
    cuts = [1001, 2001]
    for cut in cuts:
        gaps[cut] = 1
    run = Run(args, "restart")
    out, _ = run.simulate(re, im, np.zeros(count, dtype=int), gaps, zif=0, nco=-4321, notch=1,
                          breaks=[(cuts[0], "E", 200), (cuts[1], "X", 100)])
    tables = model.read_tables(TABLES)
    ok = check(len(run.segments) == 2, f"{len(run.segments)} restarts logged")
    bounds = [0] + [seg["C"] for seg in run.segments] + [len(out["C"])]
    starts = [0] + cuts + [count]
    for part in range(3):
        chan = out["C"][bounds[part]:bounds[part + 1]]
        exp_re, exp_im = model.chain_exact(tables, re[starts[part]:starts[part + 1]],
                                           im[starts[part]:starts[part + 1]], 0, -4321)
        lost = len(exp_re) - len(chan)
        ok &= check(0 <= lost <= 8, f"segment {part}: {len(chan)} outputs of {len(exp_re)}, "
                                    f"{lost} still in the pipeline at the break")
        same = np.array_equal(chan[:, 0], exp_re[:len(chan)]) and np.array_equal(chan[:, 1], exp_im[:len(chan)])
        ok &= check(same, f"segment {part}: bit-exact against the model started from zero state")
        # Notches restart unlocked, so they pass their input until the levels settle. A
        # notch sample that leaves in the cycle of a break is logged after the marker, so the
        # notch stream is cut where the filter stream is.
        notch_start = bounds[part]
        passed = out["N"][notch_start:notch_start + min(len(chan), 1000), :2]
        ok &= check(np.array_equal(passed, chan[:len(passed), :2]),
                    f"segment {part}: notches pass the first {len(passed)} samples unchanged")
    return ok


def test_two_notches(args):
    rng = np.random.default_rng(18)
    count = 30000
    sigma = 1000.0
    n = np.arange(count)
    cw = [(1.3, np.sqrt(10 * 2) * sigma), (-2.1, np.sqrt(6 * 2) * sigma)]
    data = band_noise(count, sigma, rng)
    for freq, amp in cw:
        data = data + amp * np.exp(2j * np.pi * freq / FS * n + 1j * freq)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, locked = Run(args, "two_notches").simulate(re, im, np.zeros(count, dtype=int),
                                                    spacing(count, rng), notch=1)
    ok = check(locked == 3, f"notch_locked = {locked:03b}, expected 011")
    start = 20000
    for freq, _ in cw:
        before = cw_power(out["C"][start:count], freq, start)
        after = cw_power(out["N"][start:count], freq, start)
        suppression = 10 * np.log10(before / max(after, 1e-9))
        ok &= check(suppression >= 30, f"CW at {freq:+.1f} MHz suppressed by {suppression:.1f} dB >= 30 dB")
    ok &= check_report(Run.last, [freq for freq, _ in cw])
    return ok


def test_weak_cw(args):
    rng = np.random.default_rng(19)
    count = 40000
    sigma = 1000.0
    cw_freq = -0.9
    n = np.arange(count)
    wanted = band_noise(count, sigma, rng)
    data = wanted + np.sqrt(0.25 * 2) * sigma * np.exp(2j * np.pi * cw_freq / FS * n)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, locked = Run(args, "weak_cw").simulate(re, im, np.zeros(count, dtype=int),
                                                spacing(count, rng), notch=1)
    ok = check(locked == 1, f"CW 6 dB below the signal, notch_locked = {locked:03b}, expected 001")
    start = 20000
    before = cw_power(out["C"][start:count], cw_freq, start)
    after = cw_power(out["N"][start:count], cw_freq, start)
    suppression = 10 * np.log10(before / max(after, 1e-9))
    ok &= check(suppression >= 25, f"CW 6 dB below the signal suppressed by {suppression:.1f} dB >= 25 dB")
    residual = notch_residual(out, wanted, start, count)
    total = 10 * np.log10(before / np.mean(np.abs(residual) ** 2))
    ok &= check(total >= 25, f"all CW power left after the notch {total:.1f} dB below the CW >= 25 dB")
    return ok


def test_cw_hold(args):
    """A CW 6 dB below the signal for 22 ms, then gone: one lock near the CW, held, and one release."""
    rng = np.random.default_rng(23)
    on = 400000
    count = on + 60000
    sigma = 1000.0
    cw_freq = 1.234
    n = np.arange(count)
    cw = np.sqrt(0.25 * 2) * sigma * np.exp(2j * np.pi * cw_freq / FS * n + 0.3j)
    data = band_noise(count, sigma, rng) + np.where(n < on, cw, 0)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    run = Run(args, "cw_hold")
    out, locked = run.simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng), notch=1)
    changes = [(at, value & 1) for at, value in run.lock_changes]
    changes = [change for k, change in enumerate(changes) if k == 0 or change[1] != changes[k - 1][1]]
    ok = check(len(changes) == 2 and changes[0][1] == 1 and changes[1][1] == 0,
               f"notch 0 lock changes {changes}, expected one lock and one release")
    if changes:
        first = changes[0][0]
        ok &= check(first < 40000, f"notch 0 locks after {first} samples < 40000")
        last = changes[1][0] if len(changes) > 1 else count
        theta = out["T"][first:min(last, on), 0].astype(np.int64)
        wrapped = (theta + 2 ** (model.NCO_W - 1)) % 2 ** model.NCO_W - 2 ** (model.NCO_W - 1)
        error_hz = np.max(np.abs(wrapped / 2 ** model.NCO_W * FS - cw_freq)) * 1e6
        ok &= check(error_hz < 5000, f"notch 0 angle within {error_hz:.0f} Hz of the CW while locked < 5 kHz")
        if len(changes) > 1:
            ok &= check(on < changes[1][0] < on + 40000,
                        f"notch 0 releases {changes[1][0] - on} samples after the CW ends, within 40000")
    ok &= check(locked == 0, f"notch_locked = {locked:03b} at the end, expected 000")
    return ok


def test_adjacent(args):
    """Zero IF, an adjacent channel 30 dB above the wanted one at +8 MHz.

    With the 60 dB stopband the adjacent channel must leave at least 30 dB below
    the wanted signal after the channel filter.
    """
    rng = np.random.default_rng(20)
    count = 12000
    n = np.arange(count)
    wanted = band_noise(count, 100.0, rng)
    adjacent = band_noise(count, 100.0 * np.sqrt(1000.0), rng) * np.exp(2j * np.pi * 8.0 / FS * n)
    data = wanted + adjacent
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, _ = Run(args, "adjacent").simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng))
    tables = model.read_tables(TABLES)
    ok = compare_exact(out, tables, re, im, 1, 0)
    clean = model.chain_float(tables, np.round(wanted.real), np.round(wanted.imag), 1, 0)
    start = 1000
    y = out["C"][start:len(clean), 0] + 1j * out["C"][start:len(clean), 1]
    ref = clean[start:start + len(y)]
    margin = 10 * np.log10(np.mean(np.abs(ref) ** 2) / np.mean(np.abs(y - ref) ** 2))
    ok &= check(margin >= 30, f"adjacent channel at +30 dB leaves {margin:.1f} dB below the wanted signal >= 30 dB")
    return ok


def test_lock_threshold(args):
    """CFG_R2C lock share of 1/2: the weak CW of weak_cw removes far less, so nothing locks."""
    rng = np.random.default_rng(19)
    count = 40000
    sigma = 1000.0
    n = np.arange(count)
    data = band_noise(count, sigma, rng) + np.sqrt(0.25 * 2) * sigma * np.exp(2j * np.pi * -0.9 / FS * n)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    run = Run(args, "lock_threshold")
    _, locked = run.simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng), notch=1,
                             plusargs=["+lock_shift=1"])
    ok = check(locked == 0 and not run.lock_changes,
               f"lock share 1/2, notch_locked = {locked:03b} with {len(run.lock_changes)} changes, expected none")
    return ok


def test_level_target(args):
    """CFG_R2C level target of 1500 instead of the reset value."""
    rng = np.random.default_rng(22)
    count = 60000
    data = band_noise(count, 300.0, rng)
    re = np.round(data.real).astype(int)
    im = np.round(data.imag).astype(int)
    out, _ = Run(args, "level_target").simulate(re, im, np.zeros(count, dtype=int), spacing(count, rng),
                                                plusargs=["+level_target=1500"])
    tail = out["O"][-10000:, :2]
    level = np.mean(np.abs(tail[:, 0]) + np.abs(tail[:, 1]))
    return check(abs(level / 1500 - 1) < 0.05, f"output level {level:.0f}, target 1500 within 5 %")


TESTS = {
    "coeffs": test_coeffs,
    "impulse": test_impulse,
    "blank_lowif": test_blank_lowif,
    "lock_threshold": test_lock_threshold,
    "level_target": test_level_target,
    "tone": test_tone,
    "stopband": test_stopband,
    "notch": test_notch,
    "notch_idle": test_notch_idle,
    "level": test_level,
    "restart": test_restart,
    "two_notches": test_two_notches,
    "weak_cw": test_weak_cw,
    "cw_hold": test_cw_hold,
    "adjacent": test_adjacent,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim-args", default="+verilator+rand+reset+2 +verilator+seed+1")
    parser.add_argument("tests", nargs="*", default=list(TESTS))
    args = parser.parse_args()
    failed = []
    for name in args.tests:
        print(f"--- r2c_{name}")
        try:
            passed = TESTS[name](args)
        except AssertionError as error:
            print(f"FAIL {error}")
            passed = False
        if not passed:
            failed.append(name)
    print("r2c tests: " + ("all passed" if not failed else "failed: " + " ".join(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
