"""Transmitter: payload, mapping, interleaving, pilots, TPS and OFDM at 2x."""

import numpy as np

from . import params as P
from .interleave import interleave
from .mapping import map_cells


class Segment:
    """A run of symbols sent with one mode, guard and constellation."""

    def __init__(self, mode, guard, constel, alpha, symbols, sp_start=0, continues=False):
        self.mode = mode
        self.continues = continues
        self.guard = guard
        self.constel = constel
        self.alpha = alpha
        self.symbols = symbols
        self.sp_start = sp_start
        self.N = P.FFT_SIZE[mode]
        self.K = P.ACTIVE[mode]
        self.D = P.DATA_CELLS[mode]
        self.Ng = P.guard_len(mode, guard)
        self.v = P.BITS_PER_CELL[constel]

    def phase(self, s):
        return (self.sp_start + s) % 4


def transmit(segment, tables, rng, tps_state=None):
    """Build the cells and the 2x-oversampled baseband of one segment.

    tps_state carries the TPS cells of the previous segment when this one
    continues it, so the differential encoding runs on without a break.
    """
    seg = segment
    cmap = tables.maps[seg.mode]
    S, K, D, v = seg.symbols, seg.K, seg.D, seg.v
    N2, Ng2 = 2 * seg.N, 2 * seg.Ng
    _, bins = P.carrier_bins(seg.mode)
    bins2 = (np.arange(K) - (K - 1) // 2) % N2

    payload = rng.integers(0, 2, size=(S, D, v))
    tps_bits = rng.integers(0, 2, size=S)
    cells = np.zeros((S, K), dtype=complex)
    addr_bits = np.empty_like(payload)
    if tps_state is None:
        tps_cell = (1.0 - 2.0 * cmap.ref[cmap.tps_list]).astype(complex)
    else:
        tps_cell = tps_state
    wave = np.empty(S * (N2 + Ng2), dtype=complex)

    for s in range(S):
        phase = seg.phase(s)
        odd = s % 2
        addr_bits[s] = interleave(payload[s], cmap.symperm, tables.bitperm, odd)
        X = cells[s]
        X[cmap.data_index[phase]] = map_cells(addr_bits[s], seg.constel, seg.alpha)
        pilots = cmap.sp[phase] | cmap.cp
        X[pilots] = cmap.pilot_value[pilots]
        tps_cell = tps_cell * (1 - 2 * tps_bits[s])
        X[cmap.tps_list] = tps_cell

        spectrum = np.zeros(N2, dtype=complex)
        spectrum[bins2] = X
        body = np.fft.ifft(spectrum) * N2 / np.sqrt(seg.N)
        start = s * (N2 + Ng2)
        wave[start:start + Ng2] = body[-Ng2:]
        wave[start + Ng2:start + Ng2 + N2] = body

    return {
        "cells": cells,
        "payload": payload,
        "addr_bits": addr_bits,
        "tps_bits": tps_bits,
        "wave": wave,
        "tps_state": tps_cell,
    }


def signal_power(segment, tables):
    """Mean power per 1x sample of the transmitted wave."""
    cmap = tables.maps[segment.mode]
    pilots = 0.0
    for phase in range(4):
        mask = cmap.sp[phase] | cmap.cp
        pilots += np.sum(np.abs(cmap.pilot_value[mask]) ** 2)
    per_symbol = segment.D + pilots / 4 + len(cmap.tps_list)
    return per_symbol / segment.N
