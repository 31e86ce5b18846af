"""Channel: echoes, Doppler, clock and frequency offsets, interference, noise."""

import numpy as np

from . import dsp
from . import params as P

FS2 = P.ADC_RATE
RF_RMS = 2.0 ** 13
IF_PASS_HZ = 3.9e6
IF_STOP_HZ = 4.2e6


def jakes(length, doppler_hz, rng, sinusoids=16):
    t = np.arange(length) / FS2
    theta = rng.uniform(0, 2 * np.pi, sinusoids)
    phi = rng.uniform(0, 2 * np.pi, sinusoids)
    out = np.zeros(length, dtype=complex)
    for a, b in zip(theta, phi):
        out += np.exp(1j * (2 * np.pi * doppler_hz * np.cos(a) * t + b))
    return out / np.sqrt(sinusoids)


def envelope(n, fades, path, branch=None):
    """Amplitude of one path at samples n of the transmit grid: 1, and 0 inside each of its fades.

    A fade is {"path", "start", "stop", "ramp"} in samples of the 2x transmit
    grid, with an optional "branch". The edges are raised-cosine ramps.
    """
    n = np.asarray(n, dtype=float)
    out = np.ones(len(n))
    for fade in fades:
        if fade["path"] != path or fade.get("branch", branch) != branch:
            continue
        ramp = max(int(fade.get("ramp", 1)), 1)
        start, stop = fade["start"], fade["stop"]
        down = np.clip((n - start) / ramp, 0, 1)
        up = np.clip((stop - n) / ramp, 0, 1)
        gain = 0.5 * (1 + np.cos(np.pi * np.minimum(down, up)))
        out *= np.where((n >= start) & (n <= stop), gain, 1.0)
    return out


def band_noise(length, rng, half_width_hz):
    noise = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
    shaped = dsp.fft_mask(noise, FS2, half_width_hz - 50e3, half_width_hz)
    return shaped / np.sqrt(np.mean(np.abs(shaped) ** 2))


def composite(waves, gaps):
    """Join segment waves on the 2x transmit grid with silent gaps before each."""
    parts, starts, position = [], [], 0
    for wave, gap in zip(waves, gaps):
        parts.append(np.zeros(gap, dtype=complex))
        position += gap
        starts.append(position)
        parts.append(wave)
        position += len(wave)
    return np.concatenate(parts), starts


def apply(tx, spec, rng, branches=2):
    """Pre-tuner samples per branch in rf units, and the genie record."""
    eps = spec.get("sco_ppm", 0.0) * 1e-6
    d0 = spec.get("delay", 0.0)
    samples = spec["samples"]
    f_off = spec.get("freq_offset_hz", 0.0)
    paths = spec.get("paths", [[0.0, 0.0]])
    gains = np.array([10 ** (g / 10) for _, g in paths])
    gains = gains / gains.sum()
    doppler = spec.get("doppler_hz", 0.0)
    fades = spec.get("fades", [])
    snr = spec.get("snr_db")
    branch_gain = spec.get("branch_gain_db", [0.0] * branches)
    n = np.arange(samples)
    positions = n / (1 + eps) - 2 * d0
    ref = np.sqrt(spec["signal_power"])
    impulse = spec.get("impulse")
    impulses = []
    if impulse:
        period = impulse["period"]
        for start in range(impulse.get("first", 0), samples - period, period):
            impulses.append(start + int(rng.integers(0, period - impulse["length"])))
    out = np.zeros((samples, branches), dtype=complex)

    for b in range(branches):
        faded = np.zeros(len(tx), dtype=complex)
        for index, ((tau, _), power) in enumerate(zip(paths, gains)):
            if doppler > 0:
                amplitude = jakes(len(tx), doppler, rng)
            else:
                amplitude = np.exp(2j * np.pi * rng.uniform()) if len(paths) > 1 else 1.0
            if fades:
                amplitude = amplitude * envelope(np.arange(len(tx)), fades, index, b)
            faded += np.sqrt(power) * amplitude * dsp.delay(tx, 2 * tau)
        y = dsp.interpolate(faded, positions) if (eps or d0 != int(d0)) else dsp.delay(faded, 2 * d0)[:samples]
        if len(y) < samples:
            y = np.concatenate([y, np.zeros(samples - len(y), dtype=complex)])
        y = y * np.exp(2j * np.pi * f_off / FS2 * n) * 10 ** (branch_gain[b] / 20)

        cw = spec.get("cw")
        if cw and b in cw.get("branches", range(branches)):
            y += ref * 10 ** (cw["level_db"] / 20) * np.exp(2j * np.pi * (cw["freq_hz"] / FS2 * n + rng.uniform()))
        tones = spec.get("tones")
        if tones and b in tones["branches"]:
            # A tone of amplitude A at a carrier centre puts N A^2 into that carrier, where the noise is 10^(-SNR/10)
            amplitude = np.sqrt(10 ** ((tones["carrier_db"] - snr) / 10) / tones["fft_size"])
            for freq in tones["freqs_hz"]:
                y += amplitude * np.exp(2j * np.pi * (freq / FS2 * n + rng.uniform()))
        adjacent = spec.get("adjacent")
        if adjacent:
            other = band_noise(samples, rng, 3.81e6) * np.exp(2j * np.pi * adjacent["offset_hz"] / FS2 * n)
            y += ref * 10 ** (adjacent["level_db"] / 20) * other
        for at in impulses:
            length = impulse["length"]
            burst = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
            y[at:at + length] += ref * 10 ** (impulse["level_db"] / 20) * burst
        if snr is not None:
            sigma = np.sqrt(2.0 / 10 ** (snr / 10))
            y += sigma * (rng.standard_normal(samples) + 1j * rng.standard_normal(samples)) / np.sqrt(2)
        if not spec.get("zero_if", True):
            y = dsp.fft_mask(y, FS2, IF_PASS_HZ, IF_STOP_HZ)
        out[:, b] = y

    scale = RF_RMS * 10 ** (spec.get("level_db", 0.0) / 20) / np.sqrt(spec["signal_power"])
    genie = {
        "eps": eps,
        "delay": d0,
        "freq_offset_hz": f_off,
        "path_delays": np.array([tau for tau, _ in paths], dtype=float),
        "path_gains": gains,
        "scale": scale,
        "impulses": np.array(impulses, dtype=np.int64),
        "impulse_length": spec.get("impulse", {}).get("length", 0),
        "cw_hz": spec["cw"]["freq_hz"] if spec.get("cw") else np.nan,
    }
    return out * scale, genie
