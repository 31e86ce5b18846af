"""Constellation mapping, soft demapping and MER."""

import numpy as np

from . import params as P


def axis_levels(constel, alpha_field):
    """Unnormalized magnitudes per axis, indexed by the magnitude bits."""
    alpha = 1 if constel == 0 else P.ALPHA_VALUE[alpha_field]
    if constel == 0:
        return np.array([alpha], dtype=float)
    if constel == 1:
        return np.array([alpha + 2, alpha], dtype=float)
    return np.array([alpha + 6, alpha + 4, alpha, alpha + 2], dtype=float)


def map_cells(bits, constel, alpha_field):
    """bits: (cells, v) in y0..y(v-1) order. Returns unit-power cells."""
    v = P.BITS_PER_CELL[constel]
    levels = axis_levels(constel, alpha_field)
    axes = []
    for axis in range(2):
        sign = 1 - 2 * bits[:, axis]
        index = np.zeros(len(bits), dtype=np.int64)
        for e in range(axis + 2, v, 2):
            index = 2 * index + bits[:, e]
        axes.append(sign * levels[index])
    return (axes[0] + 1j * axes[1]) / P.norm_factor(constel, alpha_field)


def bit_metrics(cells, constel, alpha_field):
    """Metrics per interface rule, shape (cells, v): positive favours 0."""
    v = P.BITS_PER_CELL[constel]
    alpha = 1 if constel == 0 else P.ALPHA_VALUE[alpha_field]
    scaled = cells * P.norm_factor(constel, alpha_field)
    out = np.empty((len(cells), v))
    for axis, u in enumerate((scaled.real, scaled.imag)):
        out[:, axis] = u
        if constel == 1:
            out[:, axis + 2] = np.abs(u) - (alpha + 1)
        elif constel == 2:
            out[:, axis + 2] = np.abs(u) - (alpha + 3)
            out[:, axis + 4] = np.abs(np.abs(u) - (alpha + 3)) - 2
    return out


def round_half_away(x):
    return np.sign(x) * np.floor(np.abs(x) + 0.5)


def soft_values(cells, csi, constel, alpha_field, soft4):
    limit = 7 if soft4 else 3
    scale = 2.0 if soft4 else 1.0
    metric = bit_metrics(cells, constel, alpha_field) * (csi[:, None] / 64.0) * scale
    return np.clip(round_half_away(metric), -limit, limit).astype(np.int64)


def nearest_point(cells, constel, alpha_field):
    levels = np.sort(axis_levels(constel, alpha_field))
    levels = np.concatenate([-levels[::-1], levels])
    norm = P.norm_factor(constel, alpha_field)
    out = []
    for u in (cells.real * norm, cells.imag * norm):
        index = np.argmin(np.abs(u[:, None] - levels[None, :]), axis=1)
        out.append(levels[index])
    return (out[0] + 1j * out[1]) / norm


def mer_db(cells, constel, alpha_field):
    ideal = nearest_point(cells, constel, alpha_field)
    error = np.sum(np.abs(cells - ideal) ** 2)
    signal = np.sum(np.abs(ideal) ** 2)
    if error <= 0:
        return 99.0
    return 10 * np.log10(signal / error)


def mer_against(cells, reference):
    """MER of cells measured against reference cells instead of the grid."""
    error = np.sum(np.abs(cells - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    if error <= 0:
        return 99.0
    # a silent reference scores as low as possible, without the log10 warning
    if signal <= 0:
        return np.float64(-np.inf)
    return 10 * np.log10(signal / error)
