"""Stand-in for the testbench and an ideal receiver, used by the self-tests."""

import os

import numpy as np

from . import fileio, tuner
from . import params as P
from .expect import Expected
from .gen import ideal_gain

COUNT_BASE = 65530


def write_rows(path, rows, columns):
    fileio.write_rows(path, np.asarray(rows, dtype=np.int64).reshape(-1, columns))


def emulate(folder, first=6, tail=3, drop_every=0, agc_step=True, afc=-2345, window=0.0, restart=None,
            deliver_first=False):
    """Write the testbench output files as an ideal receiver would produce them."""
    rf = fileio.read_rf(os.path.join(folder, "rf.txt"))
    model = Expected(folder)
    samples = model.run["samples"]
    agc = ideal_gain(rf[:samples], model.config["agc_target"])
    if agc_step:
        agc[samples // 3:] += 5
    afc_words = np.full(samples, afc, dtype=np.int64)
    adc_i, adc_q = tuner.drive(rf, agc, afc_words, model.zero_if)
    driven = np.column_stack([adc_i[:, 0], adc_q[:, 0], adc_i[:, 1], adc_q[:, 1], agc, afc_words])
    write_rows(os.path.join(folder, "adc_driven.txt"), driven, 7)
    model.receive(driven)
    for offsets in model.offsets:
        offsets[:] = window
    restarts = [[first] + ([restart + first] if restart is not None else []) for _ in model.segments]
    model.results = model.receiver.run(model.offsets, restarts)

    hp, lp, mon, tps = [], [], [], []
    parity = model.config["parity"]
    delivered = drops = 0
    last_tx = None
    pending_drop = 0
    for tx, (index, s) in enumerate(model.symbols):
        seg = model.segments[index]
        count = (COUNT_BASE + tx) % 65536
        if restart is not None and tx >= restart:
            count = tx - restart
            if tx < restart + first:
                continue
        result = model.results[index]
        if 1 < s < seg.symbols - tail:
            tps.append((count & 0xFF, result.tps[s]))
        if s < first or s >= seg.symbols - tail:
            continue
        kinds = result.kinds(s)
        x = result.x[s]
        re = np.clip(np.round(x.real * 512), -2048, 2047)
        im = np.clip(np.round(x.imag * 512), -2048, 2047)
        last = np.zeros(seg.K, dtype=np.int64)
        last[-1] = 1
        mon.append(np.column_stack([np.full(seg.K, count), np.arange(seg.K), kinds, np.zeros(seg.K),
                                    last, re, im, result.csi[s]]))
        # the first symbol of a fill reaches the monitor but not the soft-bit ports
        if not deliver_first and (s == first or (restart is not None and tx == restart + first)):
            continue
        if drop_every and s % drop_every == 0:
            drops += 1
            pending_drop = 1
            continue
        odd = (count & 1) ^ parity
        for stream, sink in zip(model.soft(tx, odd), (hp, lp)):
            if len(stream) == 0:
                continue
            beats = stream.reshape(-1, 2)
            flags = np.zeros(len(beats), dtype=np.int64)
            flags[-1] = 1
            sink.append(np.column_stack([np.full(len(beats), count), np.full(len(beats), pending_drop),
                                         flags, beats]))
        pending_drop = 0
        delivered += 1
        last_tx, last_count = tx, count

    def stack(parts, columns):
        return np.concatenate(parts) if parts else np.zeros((0, columns), dtype=np.int64)

    write_rows(os.path.join(folder, "hp.txt"), stack(hp, 5), 5)
    write_rows(os.path.join(folder, "lp.txt"), stack(lp, 5), 5)
    write_rows(os.path.join(folder, "mon.txt"), stack(mon, 8), 8)
    write_rows(os.path.join(folder, "tps.txt"), np.array(tps), 2)
    seg = model.segments[0]
    period = P.symbol_len(seg.mode, seg.guard) * P.CYCLES_PER_SAMPLE
    regs = {
        "MER": int(round(model.mer(last_tx) * 16)),
        "MER_SYMBOL": last_count,
        "ACQ": first + 4,
        "DELIVERED": delivered,
        "OUTBUF_DROPS": drops,
        "OVERRUNS": 0,
        "CELL_ERRORS": 0,
        "MON_DROPS": 0,
        "GAPS": 0,
        "CYCLES": int(0.27 * period),
        "CYCLES_MAX": int(0.3 * period),
    }
    fileio.write_pairs(os.path.join(folder, "regs.txt"), regs)
