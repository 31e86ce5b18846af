"""Symbol and bit interleaving as the receiver's inverse defines them."""

import numpy as np

from . import params as P


def deinterleave(values, symperm, bitperm, odd):
    """values: (D, v) per data-cell address in carrier order. Returns output cells (D, v)."""
    D, v = values.shape
    cells = np.empty_like(values)
    if odd:
        cells[symperm] = values
    else:
        cells[:] = values[symperm]
    blocks = cells.reshape(D // P.BITPERM_LEN, P.BITPERM_LEN, v)
    out = np.empty_like(blocks)
    for e in range(v):
        out[:, :, e] = blocks[:, bitperm[e], e]
    return out.reshape(D, v)


def interleave(bits, symperm, bitperm, odd):
    """Inverse of deinterleave: output-order bits (D, v) to carrier-order cells."""
    D, v = bits.shape
    blocks = bits.reshape(D // P.BITPERM_LEN, P.BITPERM_LEN, v)
    cells = np.empty_like(blocks)
    for e in range(v):
        cells[:, bitperm[e], e] = blocks[:, :, e]
    cells = cells.reshape(D, v)
    values = np.empty_like(cells)
    if odd:
        values[:] = cells[symperm]
    else:
        values[symperm] = cells
    return values


def split_streams(out_cells, hier):
    """Flatten output cells into the HP and LP soft-value sequences."""
    if hier:
        return out_cells[:, :2].reshape(-1), out_cells[:, 2:].reshape(-1)
    return out_cells.reshape(-1), out_cells[:, :0].reshape(-1)
