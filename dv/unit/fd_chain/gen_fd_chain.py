#!/usr/bin/env python3
"""Resampled 2K stream and expectations for the frequency-domain chain test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from scv_model import params as P  # noqa: E402
from scv_model.tables import Tables  # noqa: E402
from scv_model.tx import Segment, signal_power, transmit  # noqa: E402

# Every case is 2K with AWGN, random tables and random branch phases. A case
# may stall the FEC sinks, flush chest while one symbol enters it, raise
# framer_cmd.run in the cycle of the first sample, or shift the spectrum by a
# whole number of carriers and start the scattered pilots in another phase.
BASE = {
    "constel": 0,
    "snr_db": 30.0,
    "guard": 3,
    "ready_pct": 100,
    "symbols": 8,
    "flush_symbol": -1,
    "run_lead": 4,
    "int_offset": 0,
    "sp_offset": 0,
}
CASES = {
    "qpsk_30": {},
    "qpsk_20": {"snr_db": 20.0, "guard": 2},
    "qam16_30": {"constel": 1, "guard": 1},
    "qam16_20": {"constel": 1, "snr_db": 20.0},
    "qam64_30": {"constel": 2, "guard": 0},
    "qam64_20": {"constel": 2, "snr_db": 20.0},
    "stall_qam64_30": {"constel": 2, "ready_pct": 3, "symbols": 10},
    "flush_qam16_30": {"constel": 1, "guard": 2, "symbols": 11, "flush_symbol": 5},
    "race_qpsk_30": {"run_lead": 0},
    "offset_qam64_30": {"constel": 2, "guard": 2, "int_offset": 5, "sp_offset": 2},
}

# The r2c level loop holds the mean of |re| + |im| at 3268 on every branch, which
# for Gaussian samples is 2^11 RMS per component
SAMPLE_RMS = 3268.0 / np.sqrt(4.0 / np.pi)
LEAD = 150
TAIL = 64
BRANCH_GAIN = (1.0, 0.8)
MODE = 0


def table_rows(tables):
    """Table words of the 2K region and the bit permutations as SEL REGION INDEX VALUE."""
    cmap = tables.maps[MODE]
    rows = [(0, MODE, i, int(v)) for i, v in enumerate(cmap.cmap_words())]
    rows += [(1, MODE, i, int(v)) for i, v in enumerate(cmap.cplist_words())]
    rows += [(2, MODE, i, int(v)) for i, v in enumerate(cmap.symperm)]
    rows += [(3, MODE, i, int(v)) for i, v in enumerate(tables.bitperm.reshape(-1))]
    return rows


def build(name, seed, folder):
    case = dict(BASE, **CASES[name])
    constel, guard, symbols = case["constel"], case["guard"], case["symbols"]
    rng = np.random.default_rng([seed, sum(map(ord, name))])
    tables = Tables(seed)
    segment = Segment(MODE, guard, constel, 0, symbols, sp_start=case["sp_offset"])
    sent = transmit(segment, tables, rng)

    # The 2x wave holds only the active carriers, so its even samples are the OFDM-rate signal
    wave = sent["wave"][::2]
    power = signal_power(segment, tables)
    noise = 10.0 ** (-case["snr_db"] / 10.0)
    length = LEAD + len(wave) + TAIL
    shift = np.exp(2j * np.pi * case["int_offset"] * np.arange(length) / P.FFT_SIZE[MODE])
    branches = []
    for gain in BRANCH_GAIN:
        h = gain * np.exp(2j * np.pi * rng.random())
        y = np.zeros(length, dtype=complex)
        y[LEAD:LEAD + len(wave)] = h * wave
        y += np.sqrt(noise / 2.0) * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        branches.append(shift * y * SAMPLE_RMS / np.sqrt(gain ** 2 * power + noise))
    samples = np.stack(branches)
    quantized = np.clip(np.floor(np.stack([samples.real, samples.imag]) + 0.5), -32768, 32767)
    quantized = quantized.astype(np.int64)

    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "samples.txt"), "w") as handle:
        handle.write(f"{length}\n")
        lines = np.stack([quantized[0, 0], quantized[1, 0], quantized[0, 1], quantized[1, 1]], axis=1)
        handle.write("\n".join(" ".join(str(v) for v in row) for row in lines) + "\n")
    rows = table_rows(tables)
    with open(os.path.join(folder, "tables.txt"), "w") as handle:
        handle.write(f"{len(rows)}\n")
        handle.write("\n".join(" ".join(str(v) for v in row) for row in rows) + "\n")
    run = {key: case[key] for key in ("constel", "guard", "symbols", "ready_pct", "flush_symbol",
                                      "run_lead", "int_offset", "sp_offset")}
    run["start"] = LEAD + P.guard_len(MODE, guard)
    run["seed"] = seed
    with open(os.path.join(folder, "run.txt"), "w") as handle:
        handle.write("".join(f"{key} {value}\n" for key, value in run.items()))
    np.savez_compressed(
        os.path.join(folder, "expect.npz"),
        samples=quantized,
        cells=sent["cells"],
        payload=sent["payload"],
        tps_bits=sent["tps_bits"],
        lead=LEAD,
        table_seed=seed,
        **{key: value for key, value in case.items()},
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    build(args.case, args.seed, args.out)


if __name__ == "__main__":
    main()
