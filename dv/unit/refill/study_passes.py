#!/usr/bin/env python3
"""One refill pass against two on the use case 3 impulse case, at the block's widths."""

import argparse
import copy
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))

import refill_model as rm  # noqa: E402
from scv_model import cases, gen, rx, tuner  # noqa: E402
from scv_model.clean import IMPAIRMENTS  # noqa: E402
from scv_model import params as P  # noqa: E402
from scv_model.rx import BLANK_MARGIN  # noqa: E402

CELL_SCALE = 512
KINDS = {"data": rm.KIND_DATA}


def receiver_for(case, seed):
    rf, genie, tx, starts, segments, tables, spec = gen.synthesize(case, seed)
    agc = gen.ideal_gain(rf, case["config"]["agc_target"])
    afc = np.zeros(len(rf), dtype=np.int64)
    adc_i, adc_q = tuner.drive(rf, agc, afc, spec["zero_if"])
    pre = tuner.undo(adc_i, adc_q, agc, afc, spec["zero_if"])
    receiver = rx.Receiver(pre, genie, segments, starts, tables, [t["cells"] for t in tx],
                           fi_set=case["config"]["fi_set"])
    return receiver, receiver.run(), tx, genie


def ber(result, record, symbols):
    errors = bits = 0.0
    for s in range(gen.BER_SKIP, symbols - gen.BER_SKIP):
        odd = s % 2
        for got, sent in zip(result.soft_streams(s, odd, 1), result.bit_streams(s, odd, record["addr_bits"][s])):
            errors += np.sum(np.where(got == 0, 0.5, (got < 0) != (sent == 1)))
            bits += len(sent)
    return errors, bits


def blanked_positions(receiver, genie, s):
    """Window positions of the blanked 2x instants of symbol s, in 1/64 samples."""
    seg = receiver.segments[0]
    begin = s * (seg.N + seg.Ng) + receiver.base(0)
    out = []
    for at in genie["impulses"]:
        for m in range(max(at - BLANK_MARGIN, 0), at + genie["impulse_length"] + BLANK_MARGIN):
            j = (m - receiver.starts[0]) / 2.0 - begin
            if 0 <= j < seg.N:
                out.append(int(round(j * 64)))
    return out


def kinds(cmap, phase):
    kind = np.full(cmap.K, rm.KIND_DATA)
    kind[cmap.tps] = rm.KIND_TPS
    kind[cmap.cp] = rm.KIND_CP
    kind[cmap.sp[phase]] = rm.KIND_SP
    return kind


def refilled(receiver, result, genie, passes, stats, limit):
    seg = receiver.segments[0]
    cmap = receiver.tables.maps[seg.mode]
    log2n = int(np.log2(seg.N))
    Y = np.round(result.Y * CELL_SCALE)
    H = np.round(result.H * CELL_SCALE)
    out = np.empty_like(result.Y)
    for s in range(seg.symbols):
        positions = blanked_positions(receiver, genie, s)
        Ys, Hs = Y[:, s], H[:, s]
        if not positions or len(positions) > limit:
            stats["uncorrected" if positions else "clean"] += 1
            out[:, s] = Ys / CELL_SCALE
            continue
        stats["corrected"] += 1
        kind = kinds(cmap, seg.phase(s))
        ref_bit = (cmap.pilot_value.real < 0).astype(int)
        records = [(p, 0, (1 << Y.shape[0]) - 1) for p in positions]
        fixed, _ = rm.refill(Ys, Hs, kind, ref_bit, seg.constel, seg.alpha, log2n, records)
        if passes == 2:
            second = rm.decide(fixed, Hs, kind, ref_bit, seg.constel, seg.alpha)
            fixed, _ = rm.refill(Ys, Hs, kind, ref_bit, seg.constel, seg.alpha, log2n, records, decisions=second)
        out[:, s] = fixed / CELL_SCALE
    return out


def rerun(receiver, result, Y):
    """Equalize, weight and demap the refilled cells as the model does."""
    again = copy.copy(result)
    seg = receiver.segments[0]
    cmap = receiver.tables.maps[seg.mode]
    data_mask = np.stack([cmap.data[seg.phase(s)] for s in range(seg.symbols)])
    x, combined, _ = receiver.track_noise(seg, cmap, Y, result.H, data_mask, (0,))
    csi = np.empty_like(result.csi)
    for s in range(seg.symbols):
        data = data_mask[s]
        mean = combined[s][data].mean() if s == 0 else combined[s - 1][data_mask[s - 1]].mean()
        csi[s] = np.clip(np.floor(combined[s] * 64.0 / mean + 0.5), 0, 255)
    again.Y, again.x, again.csi = Y, x, csi
    return again


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=40)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--clean-channel", action="store_true",
                        help="take the channel estimates from the run without impulses")
    parser.add_argument("--max", type=int, default=64, help="instants per symbol (REFILL_MAX)")
    args = parser.parse_args()
    case = cases.get("impulse_2k")
    clean_case = copy.deepcopy(case)
    for key in IMPAIRMENTS:
        clean_case["channel"].pop(key, None)
    totals = {name: [0.0, 0.0] for name in ("clean", "blanked", "one pass", "two passes")}
    stats = {"clean": 0, "corrected": 0, "uncorrected": 0}
    for seed in range(args.first, args.first + args.seeds):
        receiver, results, tx, genie = receiver_for(case, seed)
        symbols = receiver.segments[0].symbols
        _, clean_results, clean_tx, _ = receiver_for(clean_case, seed)
        if args.clean_channel:
            results[0].H = clean_results[0].H
        runs = {"clean": (clean_results[0], clean_tx[0]), "blanked": (results[0], tx[0])}
        for passes, name in ((1, "one pass"), (2, "two passes")):
            Y = refilled(receiver, results[0], genie, passes, stats if passes == 1 else {k: 0 for k in stats}, args.max)
            runs[name] = (rerun(receiver, results[0], Y), tx[0])
        for name, (result, record) in runs.items():
            e, b = ber(result, record, symbols)
            totals[name][0] += e
            totals[name][1] += b
        line = ", ".join(f"{n} {t[0] / t[1]:.2e} ({t[0]:.1f})" for n, t in totals.items())
        print(f"seed {seed}: {line}", flush=True)
    clean = totals["clean"][0] / totals["clean"][1]
    print(f"limit {args.max}: symbols corrected {stats['corrected']}, past the limit {stats['uncorrected']}, "
          f"without instants {stats['clean']}")
    for name, (e, b) in totals.items():
        ratio = (e / b) / clean if clean > 0 else float("inf")
        print(f"{name:12s} BER {e / b:.3e}  errors {e:7.1f}  bits {b:.0f}  x clean {ratio:.2f}")


if __name__ == "__main__":
    main()
