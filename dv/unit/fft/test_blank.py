#!/usr/bin/env python3
"""Blank records of the framer against the ADC flags, computed from the sample times."""
import argparse
import os
import subprocess
import sys

import numpy as np

NCO_W = 24
PHASE_W = 16
RATE_ONE = 1 << 30
RATE_NOMINAL = 2 * RATE_ONE
MU_MASK = RATE_ONE - 1
REFILL_MAX = 64
FS_MHZ = 128.0 / 7.0
# r2c output m is centred on ADC sample m - R2C_DELAY: half of the 87-tap halfband and
# of the 137-tap channel filter, less one because the halfband keeps the odd samples
R2C_DELAY = 43 + 68 - 1
# Input k of the resampler sits in slot k - (n_in - 3) of the output due at input n_in
FARROW_BASE = 3


def check(condition, message):
    print(("PASS " if condition else "FAIL ") + message)
    return bool(condition)


def schedule(inputs, rate):
    """Output times of the timing NCO: (due input, mu) for each output, rate fixed from the start."""
    outputs = []
    remaining = 1
    mu = 0
    for n in range(inputs):
        if remaining == 1:
            outputs.append((n, mu))
            position = mu + rate
            remaining = max(1, position >> 30)
            mu = position & MU_MASK
        else:
            remaining -= 1
    return outputs


def expected_lists(case, flags):
    n_fft = 8192 if case["mode"] else 2048
    guard = n_fft >> (5 - case["guard"])
    period = n_fft + guard
    adc = len(flags)
    outputs = schedule(adc, case["rate"])
    times = np.array([(n_in - FARROW_BASE) * RATE_ONE + mu for n_in, mu in outputs], dtype=object)
    step = ((0 if case["zif"] else 1 << (NCO_W - 2)) + case["nco"]) % (1 << NCO_W)
    lists = []
    for window in range(case["windows"]):
        start = case["start"] + window * period
        per_branch = [[], []]
        for b in range(2):
            for k in np.nonzero(flags[:, b])[0]:
                m = int(k) + R2C_DELAY
                n = int(np.searchsorted(times, m * RATE_ONE, side="right")) - 1
                if n < 0 or n + 1 >= len(outputs):
                    continue
                n_in, mu = outputs[n]
                slot = m - (n_in - FARROW_BASE)
                position = 64 * (n - start) + 32 * slot - (-((-mu * 32) // RATE_ONE))
                if not 0 <= position < 64 * n_fft:
                    continue
                mix = ((int(k) * step) % (1 << NCO_W)) >> (NCO_W - PHASE_W)
                turn = ((n * case["derot"]) % (1 << NCO_W)) >> (NCO_W - PHASE_W)
                per_branch[b].append((position, (mix + turn) % (1 << PHASE_W)))
        lists.append({"start": start, "branches": per_branch})
    return lists


def run_case(args, name, case):
    rng = np.random.default_rng(case["seed"])
    n_fft = 8192 if case["mode"] else 2048
    period = n_fft + (n_fft >> (5 - case["guard"]))
    adc = 2 * (case["start"] + case["windows"] * period + 64) + 400
    flags = (rng.random((adc, 2)) < case["density"]).astype(int)
    for branch, first, length in case.get("bursts", []):
        flags[first:first + length, branch] = 1
    gaps = np.full(adc, 23, dtype=int)
    for first in range(200, adc - 16, 700):
        gaps[first:first + 6] = 16
        gaps[first + 6:first + 12] = 30

    folder = os.path.join(args.build, "blank", name)
    os.makedirs(folder, exist_ok=True)
    stim = os.path.join(folder, "stim.txt")
    log = os.path.join(folder, "log.txt")
    with open(stim, "w") as handle:
        for gap, (f0, f1) in zip(gaps, flags):
            handle.write(f"S {gap} {f0} {f1}\n")
    cmd = [args.binary, *args.sim_args.split(), f"+stim={stim}", f"+log={log}",
           f"+zif={case['zif']}", f"+nco={case['nco']}", f"+derot={case['derot']}",
           f"+rate={case['rate']}", f"+mode={case['mode']}", f"+guard={case['guard']}",
           f"+start={case['start']}", f"+windows={case['windows']}", f"+stall={case.get('stall', -10)}",
           f"+ready={case.get('ready', 60)}", f"+watchdog={int(gaps.sum()) + 100000}"]
    result = subprocess.run(cmd, capture_output=True, text=True)
    sys.stdout.write(result.stdout[-800:])
    text = result.stdout + result.stderr
    if result.returncode != 0 or "Assertion failed" in text or "%Error" in text:
        sys.stdout.write(result.stderr[-1500:])
        raise AssertionError(f"{name}: simulation failed")

    records = []
    windows = []
    with open(log) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "R":
                records.append([int(v) for v in fields[1:]])
            elif fields[0] == "W":
                windows.append((int(fields[1]), int(fields[2])))

    expected = expected_lists(case, flags)
    ok = check(len(windows) == case["windows"], f"{name}: {len(windows)} windows of {case['windows']}")
    for window, (count, start) in enumerate(windows):
        ok &= check(count == window and start == expected[window]["start"],
                    f"{name}: window {count} starts at {start}, expected {expected[window]['start']}")

    # Split the stream into lists at the records with last set
    lists = []
    current = []
    for record in records:
        current.append(record)
        if record[6]:
            lists.append(current)
            current = []
    ok &= check(not current, f"{name}: every list is closed by a record with last")
    ok &= check(len(lists) == case["windows"], f"{name}: {len(lists)} lists for {case['windows']} windows")

    total = 0
    for window, got in enumerate(lists[:case["windows"]]):
        want = expected[window]
        counts = all(r[0] == window for r in got)
        if window == case.get("stall", -10) + 1:
            lone = len(got) == 1 and got[0][1] == 0 and got[0][5] == 1
            ok &= check(counts and lone, f"{name}: window {window} claimed during a stall leaves as a lone"
                                         " record with overflow set")
            continue
        # one record per instant, in position order, with the mask of the branches blanked there
        masks = {}
        for b in range(2):
            for p, ph in want["branches"][b]:
                mask, phase = masks.get(p, (0, ph))
                if phase != ph:
                    raise AssertionError(f"{name}: branches disagree on the phase at {p}")
                masks[p] = (mask | 1 << b, ph)
        instants = sorted((p, m, ph) for p, (m, ph) in masks.items())
        wanted = [(m, p, ph) for p, m, ph in instants[:REFILL_MAX]]
        overflow = int(len(instants) > REFILL_MAX)
        shared = sum(1 for _, m, _ in instants if m == 3)
        if not wanted:
            lone = len(got) == 1 and got[0][1] == 0 and got[0][6] == 1 and got[0][5] == overflow
            ok &= check(counts and lone, f"{name}: window {window} without instants sends a lone closing record")
            continue
        received = [(r[2], r[3], r[4]) for r in got if r[1]]
        same = received == wanted and all(r[1] for r in got)
        ok &= check(counts and same,
                    f"{name}: window {window}, {len(received)} records of {len(instants)} instants (branch 0 "
                    f"{len(want['branches'][0])}, branch 1 {len(want['branches'][1])}, {shared} on both) against "
                    f"the sample times")
        if not same:
            for a, e in list(zip(received, wanted))[:6]:
                print(f"     got {a} expected {e}")
        ok &= check(got[-1][5] == overflow, f"{name}: window {window} overflow {got[-1][5]}, expected {overflow}")
        total += len(received)
    print(f"     {name}: {total} instants checked")
    return ok


PPM_200 = int(RATE_NOMINAL * 200e-6)
NCO_LOWIF = int(round(-0.37 / (FS_MHZ / (1 << NCO_W))))

CASES = {
    "lowif_2k_g4_p200": dict(seed=1, zif=0, nco=NCO_LOWIF, derot=-123457, rate=RATE_NOMINAL + PPM_200,
                             mode=0, guard=3, start=300, windows=3, density=0.004,
                             bursts=[(0, 3000, 12), (1, 3005, 9)]),
    "zif_8k_g32_m200": dict(seed=2, zif=1, nco=12345, derot=54321, rate=RATE_NOMINAL - PPM_200,
                            mode=1, guard=0, start=150, windows=2, density=0.001),
    "lowif_8k_g4_p200": dict(seed=3, zif=0, nco=NCO_LOWIF, derot=7777, rate=RATE_NOMINAL + PPM_200,
                             mode=1, guard=3, start=40, windows=1, density=0.0015),
    "zif_2k_g8_nominal": dict(seed=4, zif=1, nco=0, derot=0, rate=RATE_NOMINAL, mode=0, guard=2,
                              start=500, windows=3, density=0.0,
                              bursts=[(0, 2000, 3), (1, 6000, 2)]),
    "overflow_2k_g32": dict(seed=5, zif=0, nco=NCO_LOWIF, derot=1000, rate=RATE_NOMINAL - PPM_200,
                            mode=0, guard=0, start=200, windows=3, density=0.002,
                            bursts=[(0, 1500, 50), (1, 1530, 40), (1, 6000, 33)], ready=20),
    "runs_2k_g4": dict(seed=7, zif=1, nco=3333, derot=-2000, rate=RATE_NOMINAL - PPM_200 // 3, mode=0,
                       guard=3, start=300, windows=2, density=0.0,
                       bursts=[(0, 1000, 26), (1, 1002, 24), (0, 3500, 25), (1, 3500, 25), (1, 6200, 30),
                               (0, 6230, 5)]),
    "stall_2k_g16": dict(seed=6, zif=1, nco=-2222, derot=333, rate=RATE_NOMINAL + PPM_200 // 2,
                         mode=0, guard=1, start=100, windows=3, density=0.003, stall=0),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim-args", default="")
    parser.add_argument("cases", nargs="*", default=list(CASES))
    args = parser.parse_args()
    failed = []
    for name in args.cases:
        print(f"--- blank_{name}")
        try:
            passed = run_case(args, name, CASES[name])
        except AssertionError as error:
            print(f"FAIL {error}")
            passed = False
        if not passed:
            failed.append(name)
    print("blank tests: " + ("all passed" if not failed else "failed: " + " ".join(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
