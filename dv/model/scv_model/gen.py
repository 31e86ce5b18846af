"""Case generator: python3 -m scv_model.gen --case NAME --out DIR [--seed N]."""

import argparse
import os
import sys
import time

import numpy as np

from . import cases, channel, fileio, rx, tuner
from . import params as P
from .mapping import round_half_away
from .tables import Tables
from .tx import Segment, signal_power, transmit

BER_SKIP = 4


def build_segments(case):
    """Segments as sent, the last one with the uncounted tail symbols added."""
    out = []
    last = len(case["segments"]) - 1
    for index, s in enumerate(case["segments"]):
        previous = out[-1] if out else None
        continues = (previous is not None and s["gap"] == 0 and s["mode"] == previous.mode
                     and s["guard"] == previous.guard)
        sp_start = (previous.sp_start + previous.symbols) % 4 if continues else s["sp_start"]
        symbols = s["symbols"] + (case.get("tail", 0) if index == last else 0)
        out.append(Segment(s["mode"], s["guard"], s["constel"], s["alpha"], symbols, sp_start, continues))
    return out


def counted_symbols(case):
    return sum(s["symbols"] for s in case["segments"])


def commits(case, segments, starts):
    """Shadow-register commits, one per segment after the first, half a symbol ahead of it."""
    chan = case["channel"]
    stretch = 1 + chan.get("sco_ppm", 0.0) * 1e-6
    out = {"commits": len(segments) - 1}
    for index in range(1, len(segments)):
        seg, before = segments[index], segments[index - 1]
        number = index - 1
        out[f"commit{number}_at"] = int((starts[index] - before.N + 2 * chan.get("delay", 0.0)) * stretch)
        for field in ("mode", "guard", "constel", "alpha"):
            out[f"commit{number}_{field}"] = getattr(seg, field)
    return out


def draw(case, seed):
    """Replace the drawn parameters of a case by values taken from the seed."""
    limits = case.get("draw", {})
    if not limits:
        return
    rng = np.random.default_rng(np.random.SeedSequence([seed, 0xD4A]))
    if limits.get("guard"):
        for segment in case["segments"]:
            segment["guard"] = int(rng.integers(0, 4))
    chan = case["channel"]
    chan["freq_offset"] = round(float(rng.uniform(-1, 1) * limits.get("freq_offset", 0.0)), 3)
    chan["sco_ppm"] = round(float(rng.uniform(-1, 1) * limits.get("sco_ppm", 0.0)), 2)
    chan["delay"] = round(float(rng.uniform(0, 1) * limits.get("delay", 0.0)), 3)


def synthesize(case, seed):
    """Transmit and pass through the channel; returns everything the files need."""
    rng = np.random.default_rng(np.random.SeedSequence([seed, 0xC0F]))
    tables = Tables(case["table_seed"], case.get("continual_2k", "drawn"))
    segments = build_segments(case)
    tx = []
    for seg in segments:
        state = tx[-1]["tps_state"] if seg.continues else None
        tx.append(transmit(seg, tables, rng, state))
    gaps = [case["lead"]] + [s["gap"] for s in case["segments"][1:]]
    wave, starts = channel.composite([t["wave"] for t in tx], gaps)

    first = segments[0]
    spec = dict(case["channel"])
    spec["freq_offset_hz"] = spec.get("freq_offset", 0.0) * P.OFDM_RATE / first.N
    spec["signal_power"] = signal_power(first, tables)
    spec["zero_if"] = bool(case["config"]["input_zif"])
    arrival = len(wave) + 2 * spec.get("delay", 0.0)
    spec["samples"] = int(arrival * (1 + spec.get("sco_ppm", 0.0) * 1e-6)) - 64
    rf, genie = channel.apply(wave, spec, rng)
    rf = tuner.front_end(rf, spec)
    rf = round_half_away(rf.real) + 1j * round_half_away(rf.imag)
    return rf, genie, tx, starts, segments, tables, spec


def ideal_gain(rf, agc_target):
    """Gain word that brings each branch to the AGC target."""
    level = np.sqrt(np.mean(np.abs(rf) ** 2, axis=0))
    word = tuner.GAIN_MID + tuner.GAIN_STEPS_PER_DB * 20 * np.log10(agc_target * 8.0 / level)
    return np.tile(np.clip(np.round(word), 0, 4095), (len(rf), 1)).astype(np.int64)


def model_run(case, seed, genie_channel=False):
    """Transmit, channel, an ideal tuner and the receiver model, all in memory."""
    rf, genie, tx, starts, segments, tables, spec = synthesize(case, seed)
    zero_if = spec["zero_if"]
    agc = ideal_gain(rf, case["config"]["agc_target"])
    afc = np.zeros(len(rf), dtype=np.int64)
    adc_i, adc_q = tuner.drive(rf, agc, afc, zero_if)
    pre = tuner.undo(adc_i, adc_q, agc, afc, zero_if)
    results = rx.receive(pre, genie, segments, starts, tables, [t["cells"] for t in tx],
                         fi_set=case["config"]["fi_set"], genie_channel=genie_channel)
    return results, tx


def clean_ber_count(clean, seed):
    """Model bit errors and bits of a case without impairments, ends of each segment left out."""
    results, tx = model_run(clean, seed)
    errors = bits = 0.0
    soft4 = clean["config"]["soft4"]
    for result, record, part in zip(results, tx, clean["segments"]):
        for s in range(BER_SKIP, part["symbols"] - BER_SKIP):
            odd = s % 2
            for got, sent in zip(result.soft_streams(s, odd, soft4),
                                 result.bit_streams(s, odd, record["addr_bits"][s])):
                errors += np.sum(np.where(got == 0, 0.5, (got < 0) != (sent == 1)))
                bits += len(sent)
    return errors, bits


def generate(name, out_dir, seed=1):
    case = cases.get(name)
    case["name"] = name
    case["length"] = cases.LENGTH
    seed = case.get("seed", seed)
    draw(case, seed)
    rf, genie, tx, starts, segments, tables, spec = synthesize(case, seed)

    os.makedirs(out_dir, exist_ok=True)
    fileio.write_rf(os.path.join(out_dir, "rf.txt"), rf)
    tables.write(os.path.join(out_dir, "tables.txt"))

    first = segments[0]
    # a blind case leaves mode and guard at their reset values, the receiver finds them
    blind = case["config"]["blind"]
    config = {"blind": blind, "mode": 0 if blind else first.mode, "guard": 3 if blind else first.guard}
    config.update({k: v for k, v in case["config"].items() if k != "blind"})
    config.update({"constel": first.constel, "alpha": first.alpha})
    fileio.write_pairs(os.path.join(out_dir, "config.txt"), config)

    run = {"samples": spec["samples"], "symbols": counted_symbols(case), "tail": case.get("tail", 0),
           "seed": seed}
    run.update(case["run"])
    if case["run"].get("commit", 0):
        run.update(commits(case, segments, starts))
    run.pop("commit", None)
    fileio.write_pairs(os.path.join(out_dir, "run.txt"), run)

    fileio.save_model(os.path.join(out_dir, "model.npz"), case, seed, starts, genie, tx)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(prog="scv_model.gen")
    parser.add_argument("--case", help="case name")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true", help="print the case names")
    args = parser.parse_args(argv)
    if args.list:
        print("\n".join(sorted(cases.CASES)))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    started = time.time()
    try:
        generate(args.case, args.out, args.seed)
    except KeyError as err:
        print(f"gen: {err.args[0]}", file=sys.stderr)
        return 2
    print(f"gen: {args.case} seed {args.seed}, {cases.LENGTH} length -> {args.out} ({time.time() - started:.1f} s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
