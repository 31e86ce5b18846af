#!/usr/bin/env python3
"""Functional coverage report of the top-level runs, from Verilator's merged coverage file."""
import argparse
import glob
import itertools
import os
import subprocess
import sys

MODES = ("mode_2k", "mode_8k")
GUARDS = ("g32", "g16", "g8", "g4")
CONSTELLATIONS = ("qpsk", "qam16", "qam64", "qam16_a1", "qam16_a2", "qam16_a4", "qam64_a1", "qam64_a2",
                  "qam64_a4")
SOFT = ("soft3", "soft4")
OUTCOMES = ("found", "retry", "loss", "relock")

POINTS = {
    "cg_format.cp_mode": MODES,
    "cg_format.cp_guard": GUARDS,
    "cg_format.cp_constel": CONSTELLATIONS,
    "cg_format.cp_soft": SOFT,
    "cg_format.x_format": ["_x_".join(combo) for combo in itertools.product(MODES, GUARDS, CONSTELLATIONS, SOFT)],
    "cg_acquisition.cp_outcome": OUTCOMES,
    "cg_acquisition.cp_blind": ("known", "blind"),
    "cg_acquisition.cp_mode": MODES,
    "cg_acquisition.x_outcome": ["_x_".join(combo) for combo in itertools.product(OUTCOMES, MODES)],
    "cg_drop.cp_cause": ("outbuf", "overrun", "cell_count", "monitor"),
    "cg_drop_flag.cp_flag": ("drop_flag",),
    "cg_apb_error.cp_error": ("table_refused", "table_strobes", "read_only", "unaligned", "unmapped"),
}


def read_counts(path):
    """Hit count of every covergroup bin, by its hierarchical name."""
    counts = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '"):
                sys.exit(f"{path}:{number}: unexpected line")
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            fields = dict(field.split("\x02", 1) for field in key.split("\x01") if "\x02" in field)
            if fields.get("t") == "covergroup" and "h" in fields:
                counts[fields["h"]] = counts.get(fields["h"], 0) + int(count)
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, nargs="+", help="folders searched for the runs' coverage files")
    parser.add_argument("--report", required=True)
    args = parser.parse_args()

    merged = os.path.join(os.path.dirname(os.path.abspath(args.report)), "coverage_functional.dat")
    files = sorted({path for folder in args.runs
                    for path in glob.glob(os.path.join(folder, "**", "*.dat"), recursive=True)
                    if os.path.abspath(path) != merged})
    if not files:
        sys.exit(f"no coverage file under {' '.join(args.runs)}: run the top-level tests first")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True, stdout=subprocess.DEVNULL)
    counts = read_counts(merged)

    lines = [f"functional coverage of {len(files)} runs under {' '.join(args.runs)}", ""]
    missing = []
    total_hit = total_bins = 0
    for point, bins in POINTS.items():
        names = [f"{point}.{name}" for name in bins]
        absent = [name for name in names if name not in counts]
        missing += absent
        empty = [name.rsplit(".", 1)[1] for name in names if counts.get(name, 0) == 0 and name not in absent]
        hit = len(names) - len(empty) - len(absent)
        total_hit += hit
        total_bins += len(names)
        lines.append(f"{point:28s} {hit:4d} of {len(names):4d} bins hit")
        if empty and len(empty) <= 12:
            lines.append(f"    empty: {' '.join(empty)}")
        elif empty:
            lines.append(f"    empty: {len(empty)} bins, listed below")
    lines.append(f"\n{total_hit} of {total_bins} bins hit")
    for point, bins in POINTS.items():
        empty = [name for name in bins if counts.get(f"{point}.{name}", 1) == 0]
        if len(empty) > 12:
            lines.append(f"\nempty bins of {point}:")
            lines += [f"    {name}" for name in empty]
    if missing:
        lines.append(f"\n{len(missing)} required bins not in the coverage data:")
        lines += [f"    {name}" for name in missing]
    text = "\n".join(lines) + "\n"
    with open(args.report, "w") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
