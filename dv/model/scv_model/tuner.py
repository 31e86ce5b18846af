"""Tuner law shared by the testbench tuner model and the receiver model."""

import numpy as np

ADC_MAX = 2047
ADC_MIN = -2048
GAIN_MID = 2048
GAIN_STEPS_PER_DB = 32
NCO_BITS = 24


def gain_linear(agc_word):
    return 10.0 ** ((np.asarray(agc_word, dtype=float) - GAIN_MID) / (20.0 * GAIN_STEPS_PER_DB))


def nco_phase(afc_word):
    """Phase in turns applied to sample n, from the words of samples before n."""
    words = np.asarray(afc_word, dtype=np.int64)
    acc = np.concatenate([[0], np.cumsum(words)[:-1]]) % (1 << NCO_BITS)
    return acc / float(1 << NCO_BITS)


def quantize(x):
    return np.clip(np.floor(x + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)


def drive(rf, agc, afc, zero_if):
    """ADC words for pre-tuner samples rf (samples, branches) and the words in force."""
    n = np.arange(rf.shape[0])
    rotation = np.exp(-2j * np.pi * nco_phase(afc))
    z = rf * gain_linear(agc) * rotation[:, None]
    if zero_if:
        return quantize(z.real), quantize(z.imag)
    carrier = (1j ** (n % 4))[:, None]
    return quantize(np.sqrt(2.0) * (z * carrier).real), np.zeros(z.shape, dtype=np.int64)


def undo(adc_i, adc_q, agc, afc, zero_if):
    """Pre-tuner estimate from driven ADC words. Low IF leaves an image at fs/2."""
    n = np.arange(adc_i.shape[0])
    if zero_if:
        z = adc_i + 1j * adc_q
    else:
        z = np.sqrt(2.0) * adc_i * ((-1j) ** (n % 4))[:, None]
    rotation = np.exp(2j * np.pi * nco_phase(afc))
    return z / gain_linear(agc) * rotation[:, None]


def iq_imbalance(rf, iq):
    """Quadrature error of a zero-IF tuner, per branch.

    iq lists (gain_db, phase_deg) per branch: Q comes out with that gain and
    rotated by that phase against I. The AGC gain is real and digital AFC
    leaves afc_word at 0, so applying it before the tuner law is the same.
    """
    if not iq:
        return rf
    out = rf.copy()
    for b, (gain_db, phase_deg) in enumerate(iq):
        gain = 10.0 ** (gain_db / 20.0)
        phase = np.deg2rad(phase_deg)
        i, q = rf[:, b].real, rf[:, b].imag
        out[:, b] = i + 1j * gain * (q * np.cos(phase) - i * np.sin(phase))
    return out


def lo_error(rf, lo):
    """Local-oscillator error that steps or drifts during a case.

    From ADC sample lo["at"] on, the spectrum moves up by lo["step"] carrier
    spacings at once and by lo["drift"] carrier spacings per 100,000 samples.
    lo["spacing_hz"] is the carrier spacing of the mode.
    """
    if not lo:
        return rf
    n = np.arange(rf.shape[0], dtype=float)
    since = np.maximum(n - lo["at"], 0.0)
    step_hz = lo.get("step", 0.0) * lo["spacing_hz"]
    drift_hz = lo.get("drift", 0.0) * lo["spacing_hz"] / 1e5
    turns = (step_hz * since + 0.5 * drift_hz * since ** 2) / (128e6 / 7)
    return rf * np.exp(2j * np.pi * turns)[:, None]


def front_end(rf, spec):
    """Tuner impairments that the channel model does not carry."""
    return lo_error(iq_imbalance(rf, spec.get("iq")), spec.get("lo"))
