"""Integer model of scv_refill: first decision, reconstruction and correction."""

import re
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]

CELL_W = 12
R_W = 18
PHASE_BITS = 24
PHASE_MASK = (1 << PHASE_BITS) - 1
X_FRAC = 10
PILOT_X = 1365  # 4/3 in Q.10
TPS_X = 1 << X_FRAC
R_FRAC = 7

# Mean power of the unnormalized constellation by (constel, alpha value)
POWER = {(0, 1): 2, (1, 1): 10, (1, 2): 20, (1, 4): 52, (2, 1): 42, (2, 2): 60, (2, 4): 108}
THRESHOLDS = {0: 0, 1: 1, 2: 3}

KIND_DATA, KIND_SP, KIND_CP, KIND_TPS, KIND_NULL = range(5)


def sine_table():
    text = (ROOT / "rtl/pkg/scv_sine_pkg.sv").read_text()
    body = text.split("SINE_QUARTER = {", 1)[1].split("};", 1)[0]
    values = [int(v, 16) for v in re.findall(r"16'h([0-9a-fA-F]+)", body)]
    # the packed array lists entry 1023 first
    return np.array(values[::-1], dtype=np.int64)


TABLE = sine_table()


def alpha_value(constel, alpha_field):
    if constel == 0:
        return 1
    return {2: 2, 3: 4}.get(alpha_field, 1)


def grid_scales(constel, alpha_field):
    a = alpha_value(constel, alpha_field)
    k = np.sqrt(POWER[(constel, a)])
    return a, int(round(256 * k)), int(round((1 << X_FRAC) / k))


def twiddle(phase):
    """cos and sin in Q1.15 for a 24-bit phase in turns, from the quarter-wave table."""
    q = (np.asarray(phase, dtype=np.int64) >> 12) & 0xFFF
    quadrant = q >> 10
    index = q & 0x3FF
    ts = TABLE[index]
    tc = TABLE[1023 - index]
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [tc, -ts, -tc], ts)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [ts, tc, -ts], -tc)
    return cos, sin


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def decide(Y, H, kind, ref_bit, constel, alpha_field):
    """Y, H: (B, K) complex integers. Returns X in Q.10 as (re, im) integer arrays."""
    a, ks, xs = grid_scales(constel, alpha_field)
    yr, yi = Y.real.astype(np.int64), Y.imag.astype(np.int64)
    hr, hi = H.real.astype(np.int64), H.imag.astype(np.int64)
    zr = np.sum(hr * yr + hi * yi, axis=0)
    zi = np.sum(hr * yi - hi * yr, axis=0)
    p = np.sum(hr * hr + hi * hi, axis=0)

    def axis(z):
        rings = np.zeros_like(z)
        for j in range(THRESHOLDS[constel]):
            rings += (np.abs(z) * ks >= 256 * (a + 1 + 2 * j) * p)
        level = (a + 2 * rings) * xs
        return np.where(z >= 0, level, -level)

    xr, xi = axis(zr), axis(zi)
    pilot = (kind == KIND_SP) | (kind == KIND_CP)
    xr = np.where(pilot, np.where(ref_bit == 1, -PILOT_X, PILOT_X), xr)
    xi = np.where(pilot, 0, xi)
    tps = kind == KIND_TPS
    xr = np.where(tps, np.where(zr >= 0, TPS_X, -TPS_X), xr)
    xi = np.where(tps, 0, xi)
    null = kind == KIND_NULL
    return np.where(null, 0, xr), np.where(null, 0, xi)


def product(H, xr, xi):
    """V = H X in cell units / 4."""
    hr, hi = H.real.astype(np.int64), H.imag.astype(np.int64)
    return (hr * xr - hi * xi) >> 8, (hr * xi + hi * xr) >> 8


def steps(positions, tau, log2n):
    """Phase step per carrier of each instant, 24-bit turns."""
    pos = np.asarray(positions, dtype=np.int64)
    return (((pos << 4) + tau) << (14 - log2n)) & PHASE_MASK


def reconstruct(vr, vi, step, log2n):
    """Accumulate sum_k V_k w(k s) for one branch, instants on the first axis; returns r0."""
    K = vr.shape[0]
    k = np.arange(K, dtype=np.int64)
    phase = (np.outer(step, k)) & PHASE_MASK
    cos, sin = twiddle(phase)
    acc_r = np.sum((vr[None, :] * cos - vi[None, :] * sin) >> 15, axis=1)
    acc_i = np.sum((vr[None, :] * sin + vi[None, :] * cos) >> 15, axis=1)
    shift = log2n - 4
    if shift > 0:
        rr = (acc_r + (1 << (shift - 1))) >> shift
        ri = (acc_i + (1 << (shift - 1))) >> shift
    else:
        rr, ri = acc_r, acc_i
    return saturate(rr, R_W), saturate(ri, R_W), acc_r, acc_i


def mirror(rr, ri, step, phase_rec, cpe, K):
    """Add conj(r) exp(-2j (phi + cpe)), taken into the frame of r0."""
    final = (step * K) & PHASE_MASK
    back = step * (1 if K % 2 else 2)
    m = (-2 * ((np.asarray(phase_rec, dtype=np.int64) << 8) + cpe)) & PHASE_MASK
    cos, sin = twiddle((m + final - back) & PHASE_MASK)
    return (saturate(rr + ((rr * cos + ri * sin) >> 15), R_W),
            saturate(ri + ((rr * sin - ri * cos) >> 15), R_W))


def correct(Yb, rr, ri, step):
    K = Yb.shape[0]
    k = np.arange(K, dtype=np.int64)
    phase = (np.outer(step, k)) & PHASE_MASK
    cos, sin = twiddle(phase)
    cr = np.sum((rr[:, None] * cos + ri[:, None] * sin) >> 15, axis=0)
    ci = np.sum((ri[:, None] * cos - rr[:, None] * sin) >> 15, axis=0)
    out_r = saturate(Yb.real.astype(np.int64) + ((cr + (1 << (R_FRAC - 1))) >> R_FRAC), CELL_W)
    out_i = saturate(Yb.imag.astype(np.int64) + ((ci + (1 << (R_FRAC - 1))) >> R_FRAC), CELL_W)
    return out_r + 1j * out_i


def refill(Y, H, kind, ref_bit, constel, alpha_field, log2n, records, tau=0, cpe=(0, 0), zero_if=True,
           decisions=None):
    """One pass over a symbol. records is the window's list of (position, phase, branch mask).

    Each branch rebuilds the instants whose mask holds it, in list order.
    Returns the corrected cells and the reconstructed samples r (in the frame
    of r0, after the mirror term) keyed by (record index, branch).
    """
    B, K = Y.shape
    xr, xi = decide(Y, H, kind, ref_bit, constel, alpha_field) if decisions is None else decisions
    out = Y.copy()
    samples = {}
    for b in range(B):
        index = [i for i, (_, _, mask) in enumerate(records) if mask >> b & 1]
        if not index:
            continue
        pos = np.array([records[i][0] for i in index], dtype=np.int64)
        phi = np.array([records[i][1] for i in index], dtype=np.int64)
        step = steps(pos, tau, log2n)
        vr, vi = product(H[b], xr, xi)
        rr, ri, _, _ = reconstruct(vr, vi, step, log2n)
        if not zero_if:
            rr, ri = mirror(rr, ri, step, phi, cpe[b], K)
        for i, value in zip(index, rr + 1j * ri):
            samples[(i, b)] = value
        out[b] = correct(Y[b], rr, ri, step)
    return out, samples
