#!/usr/bin/env python3
"""Self-tests of the reference model, the generator and the checker."""

import os
import shutil
import subprocess
import sys
import time
import traceback

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.dirname(HERE)
ROOT = os.path.dirname(os.path.dirname(MODEL))
SCRATCH = os.path.join(ROOT, "build", "model", "selftest")
sys.path.insert(0, MODEL)

from scv_model import cases, check_channel, check_diversity, emulate, fileio, gen, tuner  # noqa: E402
from scv_model import params as P  # noqa: E402
from scv_model.check import Checker, Report  # noqa: E402
from scv_model.expect import Expected  # noqa: E402
from scv_model.interleave import deinterleave, interleave  # noqa: E402
from scv_model.tables import STANDARD_CP_2K, Tables  # noqa: E402

TESTS = []


def test(function):
    TESTS.append(function)
    return function


def expect(condition, message):
    if not condition:
        raise AssertionError(message)


# tables and interleavers

@test
def tables_structure():
    tables = Tables(1)
    for mode, cmap in tables.maps.items():
        K = P.ACTIVE[mode]
        expect(len(cmap.cp_list) == P.CONTINUAL[mode], "continual-pilot count")
        expect(cmap.cp[0] and cmap.cp[K - 1], "continual pilots on the band edges")
        expect(len(cmap.tps_list) == P.TPS_CARRIERS[mode], "TPS count")
        expect(not np.any(cmap.tps & (cmap.cp | cmap.sp.any(axis=0))), "TPS on a pilot")
        for phase in range(4):
            expect(cmap.data[phase].sum() == P.DATA_CELLS[mode], f"data cells in phase {phase}")
            expect(cmap.sp[phase].sum() >= K // 12, "scattered pilots")
        grid = cmap.sp.any(axis=0)
        expect(np.array_equal(np.nonzero(grid)[0], np.arange(0, K, 3)), "pilot grid every third carrier")
        words = cmap.cmap_words()
        expect(len(words) == P.FFT_SIZE[mode] and np.all(words[K:] == 0), "carrier map size")
        expect(np.all(words[:K] & 0x80), "active bit")
        expect(np.array_equal((words[:K] >> 4) & 1, cmap.cp.astype(int)), "continual bit")
        expect(np.array_equal((words[:K] >> 6) & 1, cmap.ref), "reference bit")
        cplist = cmap.cplist_words()
        expect(len(cplist) <= P.CPLIST_ENTRIES[mode] and cplist[-1] == 0x8000, "continual-pilot list end")
        expect(np.array_equal(np.sort(cmap.symperm), np.arange(P.DATA_CELLS[mode])), "H(q) permutation")
    for row in tables.bitperm:
        expect(np.array_equal(np.sort(row), np.arange(126)), "bit permutation")
    expect(Tables(1).maps[1].cp_list.tolist() == tables.maps[1].cp_list.tolist(), "tables repeat by seed")


@test
def tables_standard_continual():
    drawn, standard = Tables(1), Tables(1, "standard")
    cmap = standard.maps[0]
    expect(cmap.cp_list.tolist() == list(STANDARD_CP_2K), "standard 2K list")
    expect(np.array_equal(np.nonzero((cmap.cmap_words() >> 4) & 1)[0], cmap.cp_list), "continual bits from the list")
    expect(np.array_equal(cmap.cplist_words()[:-1], cmap.cp_list), "continual-pilot list words")
    expect(np.all(cmap.cp_list % 3 == 0), "continual pilots on the pilot grid")
    for phase in range(4):
        expect(cmap.data[phase].sum() == P.DATA_CELLS[0], f"data cells in phase {phase}")
    for name in ("tps_list", "ref", "symperm"):
        expect(np.array_equal(getattr(cmap, name), getattr(drawn.maps[0], name)), f"2K {name} as drawn")
    expect(np.array_equal(standard.maps[1].cmap_words(), drawn.maps[1].cmap_words()), "8K map as drawn")
    expect(np.array_equal(standard.bitperm, drawn.bitperm), "bit permutations as drawn")


@test
def interleaver_inverse():
    tables = Tables(3)
    rng = np.random.default_rng(5)
    for mode in (0, 1):
        cmap = tables.maps[mode]
        bits = rng.integers(0, 2, size=(P.DATA_CELLS[mode], 6))
        for odd in (0, 1):
            cells = interleave(bits, cmap.symperm, tables.bitperm, odd)
            expect(np.array_equal(deinterleave(cells, cmap.symperm, tables.bitperm, odd), bits),
                   f"mode {mode} odd {odd}")


@test
def tuner_round_trip():
    rng = np.random.default_rng(2)
    rf = 3000 * (rng.standard_normal((4000, 2)) + 1j * rng.standard_normal((4000, 2)))
    agc = np.tile([1200, 1300], (4000, 1))
    afc = rng.integers(-5000, 5000, 4000)
    i, q = tuner.drive(rf, agc, afc, True)
    back = tuner.undo(i, q, agc, afc, True)
    error = np.abs(back - rf) * tuner.gain_linear(agc)
    expect(error.max() <= 0.75, f"zero-IF round trip error {error.max():.2f} LSB")
    expect(abs(tuner.gain_linear(2048 + 32 * 6) - 10 ** (6 / 20)) < 1e-12, "gain law")
    phase = tuner.nco_phase(np.array([1 << 22, 1 << 22, 0]))
    expect(np.allclose(phase, [0, 0.25, 0.5]), "frequency word accumulates from the next sample")


@test
def model_keeps_gain_steps():
    rng = np.random.default_rng(3)
    n = 8000
    rf = 3000 * (rng.standard_normal((n, 2)) + 1j * rng.standard_normal((n, 2)))
    agc = np.full((n, 2), 1460)
    agc[n // 2:, 0] += 32
    agc[:n // 8, 1] -= 320
    afc = rng.integers(-5000, 5000, n)
    i, q = tuner.drive(rf, agc, afc, True)
    rows = np.column_stack([i[:, 0], q[:, 0], i[:, 1], q[:, 1], agc, afc])
    model = Expected.__new__(Expected)
    model.zero_if, model.config = True, {"agc_target": 0x40}
    ratio = model.undo_tuner(i, q, rows) / rf
    first, second = ratio[n // 8:n // 2].mean(axis=0), ratio[n // 2:].mean(axis=0)
    step = np.abs(second / first)
    expect(abs(step[0] - 10 ** (1 / 20)) < 0.01, f"1 dB AGC step kept as {20 * np.log10(step[0]):.2f} dB")
    expect(abs(step[1] - 1) < 0.01, f"steady branch moved by {20 * np.log10(step[1]):.2f} dB")
    settling = np.abs(ratio[:n // 8, 1].mean() / second[1])
    expect(abs(settling - 1) < 0.01, f"AGC settling left in as {20 * np.log10(settling):.2f} dB")
    expect(np.abs(np.angle(np.concatenate([first, second]))).max() < 0.01, "frequency words undone")


# model against its own transmitter

@test
def interpolator_bias():
    # one path anywhere inside a set's span, inner rows and every row
    from scv_model.fi_tables import FI_BIAS_DB, FI_SPAN
    from scv_model.rx import frequency_interpolate
    inner_limit = -49.5
    for mode in (0, 1):
        N, K = P.FFT_SIZE[mode], P.ACTIVE[mode]
        G = (K + 2) // 3
        k = np.arange(K)
        for fi_set in range(4):
            span = FI_SPAN[fi_set] * N
            delays = 300.0 + np.linspace(-span / 2, span / 2, 21)
            grid = np.exp(-2j * np.pi * 3 * np.arange(G)[None, :] * delays[:, None] / N)
            H = frequency_interpolate(grid, K, N, 300.0, fi_set)
            error = np.abs(H - np.exp(-2j * np.pi * k[None, :] * delays[:, None] / N))
            every = 20 * np.log10(error.max())
            inner = 20 * np.log10(error[:, 24:-24].max())
            expect(every <= FI_BIAS_DB[fi_set] + 0.1, f"mode {mode} set {fi_set}: bias {every:.1f} dB")
            expect(inner <= inner_limit, f"mode {mode} set {fi_set}: inner bias {inner:.1f} dB")


@test
def placement_two_paths():
    # use case 1: 0 dB paths 1638.4 apart on the 8K grid period of 2730.7 samples
    from scv_model.rx import impulse_power, place_paths
    N, K = 8192, 6817
    G = (K + 2) // 3
    g = np.arange(G)
    for first_path in (204.8, 1000.0):
        grid = (np.exp(-2j * np.pi * 3 * g * first_path / N)
                + np.exp(-2j * np.pi * 3 * g * (first_path + 1638.4) / N + 1j))[None, :]
        profile = impulse_power(grid, N)[0]
        middle = first_path + 819.2
        begin, end, _ = place_paths(profile, N, middle)
        expect(abs(begin - first_path) <= 2 and abs(end - first_path - 1638.4) <= 2,
               f"paths read at {begin:.1f} and {end:.1f}")
        # a hint on the far side of the ambiguity reads the paths 1092 apart
        begin, end, _ = place_paths(profile, N, middle + N / 6)
        expect(abs(end - begin - (N / 3 - 1638.4)) <= 6, f"other placement spans {end - begin:.1f}")


@test
def fill_start_set():
    # with FI_AUTO the first symbol of a fill takes set 3, then the measured spread decides
    from scv_model import rx
    from scv_model.fi_tables import FI_SPREAD_THR
    case = small_case(0, 1, paths=[[0.0, 0.0]])
    rf, genie, tx, starts, segments, tables, spec = gen.synthesize(case, 7)
    agc = gen.ideal_gain(rf, case["config"]["agc_target"])
    afc = np.zeros(len(rf), dtype=np.int64)
    adc_i, adc_q = tuner.drive(rf, agc, afc, spec["zero_if"])
    pre = tuner.undo(adc_i, adc_q, agc, afc, spec["zero_if"])
    receiver = rx.Receiver(pre, genie, segments, starts, tables, [t["cells"] for t in tx], fi_set=None,
                           thresholds=FI_SPREAD_THR["8k"])
    sets = [int(s) for s in receiver.run(restarts=[[0, 4]])[0].sets]
    expect(sets == [3, 0, 0, 0, 3] + [0] * (len(sets) - 5), f"sets {sets}")


@test
def noise_weight_examples():
    # the examples of Noise tracking, in state units of 1/128 log2
    from scv_model.rx import Receiver
    zones = [Receiver.rise_dead_zone(m, 3) for m in range(1, 32)]
    expect(zones[:8] == [512, 344, 302, 271, 259, 249, 240, 232], f"dead zone starts {zones[:8]}")
    expect(all(a >= b for a, b in zip(zones, zones[1:])) and zones[29:] == [180, 176],
           f"dead zone ends {zones[29:]}")
    expect(Receiver.rise_dead_zone(400, 3) == 176, "dead zone beyond the largest count")
    expect({Receiver.rise_dead_zone(m, 0) for m in range(1, 40)} == {512}, "dead zone with S = 0")

    def excess(states, levels, count):
        zone = Receiver.rise_dead_zone(count, 3)
        got = Receiver.excess(np.array(states, dtype=float)[:, None] / 128, np.array(levels) / 128,
                              np.array(levels) / 128, [zone], np.array([count >= 4]))
        return np.round(got[:, 0] * 128).tolist()

    # plain noise weighs by the offsets alone, 16 dB apart
    expect(excess([0, 680], [0, 680], 31) == [0, 648], "plain noise")
    # a 9 dB tone on branch 0, branch 1 110 above
    expect(excess([510, 110], [0, 110], 1) == [0, 78], "tone in a single measurement")
    expect(excess([510, 110], [0, 110], 2) == [166, 78], "tone in the second measurement")
    expect(excess([510, 110], [0, 110], 31) == [334, 78], "tone once the dead zone has settled")
    # a 30 dB tone on branch 0, both branches at one level
    expect(excess([1276, 0], [0, 0], 31) == [1100, 0], "strong tone")
    # a 9 dB tone on a carrier whose noise lies 8 dB below both levels, seen
    # only by the difference without the floor, from four measurements on
    expect(excess([1170, 660], [1000, 1000], 31) == [158, 0], "tone below the level")
    expect(excess([1170, 660], [1000, 1000], 3) == [0, 0], "tone below the level, three measurements")
    # the other branch's state far below its level, with the offsets 168 and 648 apart
    expect(excess([100, -400], [0, 200], 31) == [348, 168], "state below the level of a close branch")
    expect(excess([100, 80], [0, 680], 31) == [0, 648], "state below the level of a dead branch")
    # scatter of single measurements beside a branch 16 dB down or 5 dB down
    expect(excess([360, 680], [0, 680], 1) == [0, 648], "scatter beside a faded branch")
    expect(excess([200, 200], [0, 200], 1) == [0, 168], "rise beside a weaker branch")


def small_case(mode, constel, alpha=0, symbols=None, snr=40.0, **channel):
    name = "2k" if mode == 0 else "8k"
    symbols = symbols or (8 if mode == 0 else 6)
    chan = {"snr_db": snr, "freq_offset": 0.3}
    chan.update(channel)
    return cases.case([cases.segment(name, "g8", constel, symbols, alpha=alpha)], chan, lead=500)


@test
def loopback_error_free():
    for mode in (0, 1):
        for constel, alpha in ((0, 0), (1, 0), (2, 0), (1, 2), (2, 3), (2, 1)):
            case = small_case(mode, constel, alpha)
            results, tx = gen.model_run(case, 7)
            result, record = results[0], tx[0]
            for s in range(result.segment.symbols):
                for soft4 in (0, 1):
                    got = result.soft_streams(s, s % 2, soft4)
                    sent = result.bit_streams(s, s % 2, record["addr_bits"][s])
                    for g, b in zip(got, sent):
                        expect(np.all((g < 0) == (b == 1)) and np.all(g != 0),
                               f"mode {mode} constellation {constel} alpha {alpha} symbol {s}")
                payload = record["payload"][s]
                hier = P.hierarchical(constel, alpha)
                hp = result.bit_streams(s, s % 2, record["addr_bits"][s])[0]
                expect(np.array_equal(hp, payload[:, :2].reshape(-1) if hier else payload.reshape(-1)),
                       "payload order")
            expect(np.all(result.tps[1:] == record["tps_bits"][1:]), f"TPS bits mode {mode}")


@test
def mer_at_20_db():
    one = small_case(0, 1, symbols=16, snr=20.0, branch_gain_db=[0.0, -300.0])
    two = small_case(0, 1, symbols=16, snr=20.0)
    mer_one = gen.model_run(one, 3, genie_channel=True)[0][0].mer.mean()
    mer_two = gen.model_run(two, 3, genie_channel=True)[0][0].mer.mean()
    mer_pilots = gen.model_run(two, 3)[0][0].mer.mean()
    print(f"    MER one branch {mer_one:.2f} dB, two branches {mer_two:.2f} dB, "
          f"pilot-based estimate {mer_pilots:.2f} dB")
    expect(abs(mer_one - 20.0) <= 0.5, "one branch at 20 dB")
    expect(abs(mer_two - 23.0) <= 0.5, "two branches at 20 dB each")
    expect(20.5 <= mer_pilots <= mer_two, "pilot-based estimate")


@test
def generator_files():
    folder = os.path.join(SCRATCH, "gen")
    started = time.time()
    gen.generate("awgn_2k_g4_qpsk", folder, seed=4)
    elapsed = time.time() - started
    expect(elapsed < 10, f"2K generation took {elapsed:.1f} s")
    run = fileio.read_pairs(os.path.join(folder, "run.txt"))
    config = fileio.read_pairs(os.path.join(folder, "config.txt"))
    rf = fileio.read_table(os.path.join(folder, "rf.txt"), 4)
    expect(len(rf) == run["samples"], "rf.txt length")
    expect(run["symbols"] == 20 and run["tail"] == cases.TAIL_SYMBOLS, "counted and tail symbols")
    expect(len(rf) > (2000 + 24 * 5120) - 128, "rf.txt carries the tail symbols")
    level = np.sqrt(np.mean(rf[:, 0].astype(float) ** 2 + rf[:, 1].astype(float) ** 2))
    expect(7000 < level < 10000, f"rf level {level:.0f}")
    for key in ("blind", "mode", "guard", "input_zif", "afc_tuner", "parity", "constel", "alpha", "soft4",
                "data_cells_2k", "data_cells_8k", "fi_set", "agc_target", "agc_shift"):
        expect(key in config, f"config.txt lacks {key}")
    for key in ("samples", "hp_stall_pct", "lp_stall_pct", "mon_stall_pct", "reset_core_at", "reset_adc_at",
                "reset_len", "min_symbols"):
        expect(key in run, f"run.txt lacks {key}")
    sels = {}
    with open(os.path.join(folder, "tables.txt")) as handle:
        for line in handle:
            sel, region, index, value = line.split()
            sels[(sel, region)] = sels.get((sel, region), 0) + 1
            int(index), int(value)
    expect(sels[("cmap", "2k")] == 2048 and sels[("cmap", "8k")] == 8192, "carrier map lines")
    expect(sels[("symperm", "8k")] == 6048 and sels[("bitperm", "-")] == 756, "permutation lines")
    gen.generate("awgn_2k_g4_qpsk", os.path.join(SCRATCH, "gen_again"), seed=4)
    with open(os.path.join(SCRATCH, "gen_again", "rf.txt")) as a, open(os.path.join(folder, "rf.txt")) as b:
        expect(a.read() == b.read(), "generation repeats by seed")


@test
def reconfiguration_commits():
    folder = os.path.join(SCRATCH, "reconfig")
    gen.generate("reconfig_2k_8k", folder, seed=1)
    run = fileio.read_pairs(os.path.join(folder, "run.txt"))
    expect(run["commits"] == 2, "two commits")
    expect(run["commit0_constel"] == 2 and run["commit0_mode"] == 0, "constellation change first")
    expect(run["commit1_mode"] == 1 and run["commit1_constel"] == 0, "mode change second")
    segments = gen.build_segments(cases.get("reconfig_2k_8k"))
    expect(segments[1].continues and not segments[2].continues, "second segment continues the first")
    expect(segments[1].sp_start == (segments[0].sp_start + segments[0].symbols) % 4, "pilot phase runs on")
    boundary = cases.get("reconfig_2k_8k")["lead"] + 14 * 2 * 2560
    expect(boundary - 2048 - 10 <= run["commit0_at"] <= boundary - 2048 + 10, "first commit half a symbol ahead")


# checker

def run_checker(folder):
    report = Checker(folder).run()
    return {name: ok for name, ok, _ in report.rows}, report


def fresh(name, source):
    target = os.path.join(SCRATCH, name)
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target)
    return target


def edit_rows(folder, file, columns, change):
    path = os.path.join(folder, file)
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    rows = change(rows)
    np.savetxt(path, rows.reshape(-1, columns), fmt="%d")


def edit_pairs(folder, key, value):
    path = os.path.join(folder, "regs.txt")
    pairs = fileio.read_pairs(path)
    pairs[key] = value
    fileio.write_pairs(path, pairs)


@test
def checker_passes_and_fails():
    base = os.path.join(SCRATCH, "base")
    shutil.rmtree(base, ignore_errors=True)
    gen.generate("awgn_2k_g4_16qam", base, seed=2)
    emulate.emulate(base, window=-137.375)
    checker = Checker(base)
    report = checker.run()
    rows = {name: ok for name, ok, _ in report.rows}
    if not all(rows.values()):
        report.print(base)
    expect(all(rows.values()), "clean emulated output with its own window must pass")

    env = dict(os.environ, PYTHONPATH=MODEL)
    status = subprocess.run([sys.executable, "-m", "scv_model.check", "--dir", base], env=env,
                            capture_output=True).returncode
    expect(status == 0, "command-line exit status on a pass")

    def first_symbol_rows(rows):
        return np.nonzero(rows[:, 0] == rows[0, 0])[0]

    def soft_noise(rows):
        rng = np.random.default_rng(1)
        hit = rng.random(len(rows)) < 0.05
        rows[hit, 3] = np.clip(rows[hit, 3] + 3, -7, 7)
        return rows

    def drop_beat(rows):
        return np.delete(rows, len(rows) // 2, axis=0)

    def early_last(rows):
        rows[first_symbol_rows(rows)[10], 2] = 1
        return rows

    def duplicate(rows):
        index = first_symbol_rows(rows)
        return np.concatenate([rows, rows[index]])

    def flip_tps(rows):
        rows[:, 1] ^= 1
        return rows

    def cell_noise(rows):
        rng = np.random.default_rng(2)
        rows[:, 5] += np.round(rng.standard_normal(len(rows)) * 60).astype(np.int64)
        return rows

    def adc_offset(rows):
        rows[1000:1100, 0] += 3
        return rows

    def bad_carrier_order(rows):
        index = first_symbol_rows(rows)
        rows[index[[100, 101]], 1] = rows[index[[101, 100]], 1]
        return rows

    corruptions = [
        ("soft_noise", lambda f: edit_rows(f, "hp.txt", 5, soft_noise), "HP soft values"),
        ("drop_beat", lambda f: edit_rows(f, "hp.txt", 5, drop_beat), "HP whole symbols"),
        ("early_last", lambda f: edit_rows(f, "hp.txt", 5, early_last), "HP whole symbols"),
        ("duplicate", lambda f: edit_rows(f, "hp.txt", 5, duplicate), "HP order"),
        ("tps_flip", lambda f: edit_rows(f, "tps.txt", 2, flip_tps), "TPS bits"),
        ("cell_noise", lambda f: edit_rows(f, "mon.txt", 8, cell_noise), "equalized cells"),
        ("carrier_order", lambda f: edit_rows(f, "mon.txt", 8, bad_carrier_order), "monitor format"),
        ("adc", lambda f: edit_rows(f, "adc_driven.txt", 7, adc_offset), "tuner"),
        ("mer_register", lambda f: edit_pairs(f, "MER", fileio.read_pairs(os.path.join(f, "regs.txt"))["MER"] + 16),
         "MER register"),
        ("delivered", lambda f: edit_pairs(f, "DELIVERED", 3), "DELIVERED"),
        ("gap_flag", lambda f: edit_rows(f, "mon.txt", 8, lambda r: np.vstack([r[:50], [r[50, 0], r[50, 1], r[50, 2], 1,
                                                                                   *r[50, 4:]], r[51:]])),
         "monitor drops"),
        ("missing_file", lambda f: os.remove(os.path.join(f, "mon.txt")), "files"),
        ("garbage", lambda f: open(os.path.join(f, "tps.txt"), "a").write("12 x\n"), "files"),
        ("missing_register", lambda f: open(os.path.join(f, "regs.txt"), "w").write("DELIVERED 11\n"),
         "MER register"),
    ]
    for name, corrupt, row in corruptions:
        folder = fresh("corrupt_" + name, base)
        corrupt(folder)
        rows, _ = run_checker(folder)
        expect(rows.get(row) is False, f"{name}: row '{row}' did not fail")
    folder = fresh("corrupt_exit", base)
    os.remove(os.path.join(folder, "hp.txt"))
    status = subprocess.run([sys.executable, "-m", "scv_model.check", "--dir", folder], env=env,
                            capture_output=True).returncode
    expect(status == 1, "command-line exit status on a failure")


@test
def checker_first_fill_symbol():
    folder = os.path.join(SCRATCH, "first_fill")
    shutil.rmtree(folder, ignore_errors=True)
    gen.generate("echo_long_2k_g32", folder, seed=1)
    emulate.emulate(folder)
    rows, report = run_checker(folder)
    if rows.get("first fill symbol refused") is not True:
        report.print(folder)
    expect(rows.get("first fill symbol refused") is True, "first fill symbol on the monitor only must pass")
    emulate.emulate(folder, deliver_first=True)
    rows, _ = run_checker(folder)
    expect(rows.get("first fill symbol refused") is False, "delivered first fill symbol not found")


@test
def checker_diversity_rows():
    # Each fault is applied in place to a checked folder and only its own row is
    # run again, which saves a model run per fault
    def rerun(checker, row):
        checker.report = Report()
        row(checker)
        return checker.report.rows[0][1]

    folder = os.path.join(SCRATCH, "faded")
    shutil.rmtree(folder, ignore_errors=True)
    gen.generate("faded_branch_2k_g32", folder, seed=1)
    emulate.emulate(folder)
    checker = Checker(folder)
    report = checker.run()
    rows = {name: ok for name, ok, _ in report.rows}
    if rows.get("MER against maximal-ratio combining") is not True:
        report.print(folder)
    expect(rows.get("MER against maximal-ratio combining") is True, "model cells must pass the combining row")
    rng = np.random.default_rng(3)
    checker.mon[:, 5] += np.round(rng.standard_normal(len(checker.mon)) * 10).astype(np.int64)
    expect(not rerun(checker, check_channel.check_mrc_mer), "2 dB of added cell noise not found")

    # The model's own CSI dips after a fill, so the emulated streams get a flat
    # CSI and soft values without zeros before the faults go in
    folder = os.path.join(SCRATCH, "two_paths_csi")
    shutil.rmtree(folder, ignore_errors=True)
    gen.generate("two_paths_csi_2k_g4", folder, seed=1)
    emulate.emulate(folder)
    edit_rows(folder, "mon.txt", 8, lambda rows: np.column_stack([rows[:, :7], np.full(len(rows), 64)]))
    edit_rows(folder, "hp.txt", 5, lambda rows: np.column_stack([rows[:, :3], np.where(rows[:, 3:5] < 0, -3, 3)]))
    checker = Checker(folder)
    report = checker.run()
    rows = {name: ok for name, ok, _ in report.rows}
    if not (rows.get("CSI against the neighbours") and rows.get("zero soft values")):
        report.print(folder)
    expect(rows.get("CSI against the neighbours") is True, "flat CSI must pass the neighbour row")
    expect(rows.get("zero soft values") is True, "soft values without zeros must pass")

    second = np.unique(checker.hp[:, 0])[1]
    dip = checker.mon[:, 0] == second
    checker.mon[dip, 7] = 40
    expect(not rerun(checker, check_channel.check_csi_neighbours), "CSI dip on one delivered symbol not found")
    checker.mon[dip, 7] = 64
    erase = np.nonzero(checker.hp[:, 0] == second)[0][::8]
    checker.hp[erase, 3] = 0
    expect(not rerun(checker, check_channel.check_zero_soft), "zero soft values on one symbol not found")

    # The model's own CSI, as the checker computes it for the windows it finds,
    # passes both CSI rows, and one cell or one symbol's scale off fails them.
    # The emulator's CSI is not used, because a dead branch can take the
    # decision on a carrier where its first state fell low, and which carrier
    # that is moves with the window.
    def own_csi(checker):
        for occ, tx in checker.mon_aligned:
            result, s = checker.model.result_of(tx)
            occ[:, 7] = result.csi[s, occ[:, 1]]
        return sorted(check_diversity.first_occurrences(checker).items())

    for case, row, fault in (("dead_b0_decisions_2k_g32", check_diversity.check_csi_every_cell, "one cell 20 low"),
                             ("mobile_csi_scale_2k_g4", check_diversity.check_csi_scale, "one symbol 5 % high")):
        folder = os.path.join(SCRATCH, case)
        shutil.rmtree(folder, ignore_errors=True)
        gen.generate(case, folder, seed=1)
        emulate.emulate(folder)
        checker = Checker(folder)
        checker.run()
        symbols = own_csi(checker)
        expect(rerun(checker, row), f"{case}: the model's own CSI must pass")
        occ = symbols[len(symbols) // 2][1]
        if row is check_diversity.check_csi_every_cell:
            cell = np.nonzero(occ[:, 2] == 0)[0][100]
            occ[cell, 7] = max(occ[cell, 7] - 20, 0)
        else:
            occ[:, 7] = np.round(occ[:, 7] * 1.05)
        expect(not rerun(checker, row), f"{case}: {fault} not found")


@test
def checker_faded_against_dead():
    # Both runs of one draw from the emulator, with a flat CSI, soft values
    # without zeros and RATE at 0, then one fault at a time in the faded run
    from scv_model import acq

    name = "sync_faded_dead_2k_g32"
    folder = os.path.join(SCRATCH, "faded_dead")
    dead = os.path.join(folder, "reference")
    shutil.rmtree(folder, ignore_errors=True)
    for at, reference in ((folder, False), (dead, True)):
        acq.generate(name, at, 1, reference)
        emulate.emulate(at)
        edit_rows(at, "mon.txt", 8, lambda rows: np.column_stack([rows[:, :7], np.full(len(rows), 64)]))
        edit_rows(at, "hp.txt", 5, lambda rows: np.column_stack([rows[:, :3], np.where(rows[:, 3:5] < 0, -3, 3)]))
        np.savetxt(os.path.join(at, "rate.txt"), [[1000, 0], [90000, 40]], fmt="%d")
    checker = Checker(folder)
    checker.run()
    faded, _ = acq.fade_draw(cases.get(name)["checks"], 1)
    spec = cases.get(name)["checks"]["against_dead"]

    def misses(text):
        found = check_diversity.against_dead(checker, dead, faded, spec)[0]
        return [miss for miss in found if text in miss]

    found = check_diversity.against_dead(checker, dead, faded, spec)[0]
    expect(not found, f"emulated faded run against its dead run: {found}")

    # a rate preload of 5 ppm
    np.savetxt(os.path.join(folder, "rate.txt"), [[1000, 0], [90000, 10737]], fmt="%d")
    expect(misses("RATE"), "RATE of 5 ppm not found")
    np.savetxt(os.path.join(folder, "rate.txt"), [[1000, 0]], fmt="%d")

    # zeros or wrong signs on one delivered symbol, and more cell error on another
    delivered = sorted(check_channel.delivered_by_count(checker), key=lambda pair: pair[1])
    expect(len(delivered) >= 3, "emulated run delivers too few symbols")
    rows = np.nonzero(checker.hp[:, 0] == delivered[1][0][0, 0])[0][::100]
    sent = checker.hp[rows, 3].copy()
    checker.hp[rows, 3] = 0
    expect(misses("soft values of 0"), "zero soft values on one symbol not found")
    checker.hp[rows, 3] = -sent
    expect(misses("wrong signs"), "wrong signs on one symbol not found")
    checker.hp[rows, 3] = sent
    # 20 LSB per axis against about 14 of the noise at 28 dB
    occ = check_diversity.first_occurrences(checker)[delivered[2][1]]
    rng = np.random.default_rng(4)
    occ[:, 5:7] += np.round(20 * rng.standard_normal(occ[:, 5:7].shape)).astype(np.int64)
    expect(misses("MER"), "4 dB of added cell error on one symbol not found")


@test
def checker_drops_and_hierarchy():
    folder = os.path.join(SCRATCH, "stall")
    shutil.rmtree(folder, ignore_errors=True)
    gen.generate("hier_2k_a2", folder, seed=3)
    emulate.emulate(folder, drop_every=3)
    rows, report = run_checker(folder)
    if not all(rows.values()):
        report.print(folder)
    expect(all(rows.values()), "hierarchical output with whole-symbol drops must pass")
    expect("LP soft values" in rows, "LP stream checked")

    bad = fresh("corrupt_drop_flag", folder)
    edit_rows(bad, "hp.txt", 5, lambda r: np.column_stack([r[:, 0], np.zeros(len(r), dtype=np.int64), r[:, 2:]]))
    rows, _ = run_checker(bad)
    expect(rows.get("drop flags") is False, "missing drop flag not found")

    bad = fresh("corrupt_lp_split", folder)
    edit_rows(bad, "lp.txt", 5, lambda r: np.delete(r, np.arange(len(r) // 2, len(r) // 2 + 7), axis=0))
    rows, _ = run_checker(bad)
    expect(rows.get("LP whole symbols") is False, "split LP symbol not found")

    # the emulator delivers the first tail symbol last, and a cut one is not judged
    cut = fresh("tail_cut", folder)
    edit_rows(cut, "lp.txt", 5, lambda r: r[:-7])
    rows, report = run_checker(cut)
    details = {name: detail for name, _, detail in report.rows}
    expect(rows.get("LP whole symbols") is True and "1 tail" in details.get("HP whole symbols", ""),
           "cut tail symbol was judged")


@test
def checker_count_restart():
    folder = os.path.join(SCRATCH, "restart")
    shutil.rmtree(folder, ignore_errors=True)
    gen.generate("reset_core_2k", folder, seed=1)
    emulate.emulate(folder, restart=16)
    rows, report = run_checker(folder)
    if not all(rows.values()):
        report.print(folder)
    expect(all(rows.values()), "symbol counts that restart after a reset must pass")


@test
def checker_cycle_limit():
    folder = os.path.join(SCRATCH, "cycles")
    shutil.rmtree(folder, ignore_errors=True)
    gen.generate("cycles_8k_g32", folder, seed=1)
    emulate.emulate(folder)
    rows, _ = run_checker(folder)
    expect(rows.get("cycle use") is True, "cycle use within the limit")
    edit_pairs(folder, "CYCLES_MAX", int(0.9 * 388608))
    rows, _ = run_checker(folder)
    expect(rows.get("cycle use") is False, "cycle use beyond 85% not found")


@test
def dc_loop_hold_and_trim():
    from scv_model import dsp
    rng = np.random.default_rng(3)
    x = rng.normal(size=(300000, 1)) + 40.0
    bursts = np.zeros(len(x), dtype=bool)
    for at in range(20000, len(x), 5120):
        bursts[at:at + 20] = True
    hit = x + 5000.0 * bursts[:, None]
    held = dsp.dc_removal(hit, hold=bursts)
    free = dsp.dc_removal(hit)
    expect(abs(held[~bursts][-50000:].mean()) < 0.1, "DC loop holding on bursts leaves an offset")
    expect(abs(free[~bursts][-50000:].mean()) > 1.0, "bursts do not move a loop that does not hold")
    # the last gear is 2^-17 at DC_TRIM 0 and 2^-12 at 5 and above
    step = np.r_[np.zeros(200000), np.full(100000, 10.0)][:, None]
    slow = dsp.dc_removal(step)[200000 + 20000, 0]
    fast = dsp.dc_removal(step, trim=7)[200000 + 20000, 0]
    expect(fast < 1.0 < slow, f"DC_TRIM: step left {slow:.2f} at trim 0 and {fast:.2f} at trim 7")


@test
def blanker_rules():
    from scv_model import dsp
    settle = np.full(5000, 10.0)

    # the run rule's example: 112 has no over sample after it and lies 8 past 104
    magnitude = np.r_[settle, np.full(300, 10.0)]
    for n in (100, 101, 104, 112):
        magnitude[5000 + n] = 1000.0
    over, blanked = dsp.blanker(magnitude, 8, 5, 5)
    expect(np.flatnonzero(over[5000:]).tolist() == [100, 101, 104, 112], "over samples of the example")
    expect(np.flatnonzero(blanked[5000:]).tolist() == list(range(95, 110)), "runs of the example")

    # per sample, every over sample is blanked and a sample at the threshold is kept
    magnitude = np.r_[settle, 40.0, 40.5, 10.0, 1000.0, 10.0]
    over, blanked = dsp.blanker(magnitude, 8)
    expect(np.flatnonzero(blanked).tolist() == [5001, 5003] and np.array_equal(over, blanked),
           f"per-sample blanking {np.flatnonzero(blanked).tolist()}")

    # a blanked sample enters the envelope at the threshold, so a burst lifts it by 6 % at most
    burst = np.r_[settle, np.full(20, 1e4), 45.0]
    over, _ = dsp.blanker(burst, 8)
    expect(over[5000:].all(), "a 20-sample burst raised the envelope by its own level")


@test
def csi_blank_count():
    from scv_model.rx import Receiver
    power = np.full(4, 2.0)
    csi = [Receiver.scaled_csi(power, 2.0 * 1512, 1512, blanks, 2048)[0] for blanks in (0, 64, 512, 600)]
    expect(csi == [64, 56, 0, 0], f"CSI with 0, 64, 512 and 600 blanked samples in 2K: {csi}")
    expect(Receiver.scaled_csi(power, 2.0 * 6048, 6048, 64, 8192)[0] == 62, "8K blank count")


@test
def notch_through_gain_steps():
    from scv_model import params as P
    from scv_model.rx import notch
    rng = np.random.default_rng(5)
    n = np.arange(200000)
    gain = np.where(n < 80000, 1.0, 10 ** (-3 / 20))
    signal = (rng.normal(size=len(n)) + 1j * rng.normal(size=len(n))) / np.sqrt(2)
    tone = 0.7 * gain * np.exp(2j * np.pi * 1.234e6 / P.ADC_RATE * n)
    left = [10 * np.log10(np.mean(np.abs(notch(signal + tone, 1.234e6, steps) - signal) ** 2))
            for steps in (gain, None)]
    expect(left[0] < -45 and left[1] > -30, f"tone left after the notch: {left[0]:.1f} dB with the gain "
                                            f"steps, {left[1]:.1f} dB without")


@test
def common_phase_per_branch():
    from scv_model.rx import common_phase
    rng = np.random.default_rng(7)
    B, S, K = 2, 9, 400
    continual = np.zeros(K, dtype=bool)
    continual[rng.choice(K, 40, replace=False)] = True
    cells = rng.standard_normal((B, 1, K)) + 1j * rng.standard_normal((B, 1, K))
    turns = np.cumsum(rng.uniform(-0.4, 0.4, (B, S)), axis=1)
    noise = 0.01 * (rng.standard_normal((B, S, K)) + 1j * rng.standard_normal((B, S, K)))
    Y = cells * np.exp(1j * turns)[:, :, None] + noise
    phase = common_phase(Y, continual, (0, 5))
    expected = np.concatenate([turns[:, :5] - turns[:, :1], turns[:, 5:] - turns[:, 5:6]], axis=1)
    error = np.abs(np.angle(np.exp(1j * (phase - expected)))).max()
    expect(error < 0.01, f"accumulated CPE off by {error:.3f} rad")
    expect(np.all(phase[:, [0, 5]] == 0), "restart does not begin the sum again")


@test
def level_normalization_law():
    from scv_model import dsp
    rng = np.random.default_rng(5)
    n, target, start = 120000, 3268, 1000
    x = np.round(600.0 * (rng.standard_normal((n, 2)) + 1j * rng.standard_normal((n, 2))))
    x[60000:, 0] *= 2.0
    hold = np.zeros(n, dtype=bool)
    hold[90000:90400] = True
    gain = dsp.level_gain(x, target, [start, start], hold)

    # the fixed-point loop of the interface specification, one sample at a time
    def saturate(value):
        return min(max(value, -(1 << 15)), (1 << 15) - 1)

    word = int(round(gain[start, 0] * 2 ** 20))
    direct = np.empty(n - start)
    for i in range(start, n):
        direct[i - start] = word * 2.0 ** -20
        if hold[i]:
            continue
        truncated = word >> 8
        y_re = saturate((truncated * int(x[i, 0].real) + (1 << 11)) >> 12)
        y_im = saturate((truncated * int(x[i, 0].imag) + (1 << 11)) >> 12)
        word += (truncated * (target - abs(y_re) - abs(y_im))) >> 16
        word = min(max(word, 1 << 14), (1 << 26) - (1 << 8))
    error = np.abs(gain[start:, 0] / direct - 1).max()
    expect(error < 3e-3, f"gain differs from the fixed-point loop by {error:.2e}")
    expect(np.all(gain[:start] == gain[start]), "gain moved before its start")
    expect(np.all(gain[90001:90400, 0] == gain[90000, 0]), "gain moved on held samples")

    # settled level, and a 6 dB step followed with time constant 2^24 / target at any input scale
    level = np.abs((gain[:, 1] * x[:, 1]).real) + np.abs((gain[:, 1] * x[:, 1]).imag)
    expect(abs(level[20000:].mean() / target - 1) < 0.03, f"settled at {level[20000:].mean():.0f}")
    tau = int(2.0 ** 24 / target)
    for scale in (1.0, 8.0):
        step = dsp.level_gain(scale * x[:, :1], target, [start], hold)[:, 0]
        inverse = 1.0 / step
        moved = (inverse[60000 + tau] - inverse[60000]) / inverse[60000]
        expect(abs(moved - (1 - np.exp(-1))) < 0.05, f"step followed by {moved:.3f} after one time constant")

    # the clamp, reached by a branch that goes silent
    quiet = x[:, :1].copy()
    quiet[30000:] *= 1e-4
    clamped = dsp.level_gain(quiet, target, [start])[:, 0]
    expect(clamped.max() == dsp.LEVEL_HIGH, f"gain peaks at {clamped.max():.3f}, not at the clamp")


@test
def bit_error_counts():
    from scv_model import check, clean
    expect(clean.percentile_count(5.0) == 11 and clean.percentile_count(0.0) == 0, "Poisson percentile")
    ok, _ = check.model_count_test(22, 10, 1e6)
    expect(ok, "22 errors against a model count of 10 (limit 22)")
    ok, _ = check.model_count_test(23, 10, 1e6)
    expect(not ok, "23 errors against a model count of 10 passed")
    case = cases.get("impulse_2k")
    figure = clean.figure(case)
    expect(figure is not None and figure[0] >= clean.MIN_ERRORS, "clean figure of impulse_2k")
    rate = figure[0] / figure[1]
    bits = 6.0 / (2 * rate)
    limit = clean.percentile_count(6.0)
    expect(check.clean_count_test(case, limit, bits)[0], "count at the limit must pass")
    expect(not check.clean_count_test(case, limit + 1, bits)[0], "count above the limit passed")
    expect(not check.clean_count_test(case, 0, 4.0 / (2 * rate))[0], "a run predicting 4 errors passed")
    expect(subprocess.run([sys.executable, "-m", "scv_model.clean", "--check"], cwd=MODEL).returncode == 0,
           "a case with an impairment has no clean figure")


@test
def acquisition_checks():
    from scv_model import acq
    trial = acq.Trial.__new__(acq.Trial)
    # a folder without resync.txt, so the acquisition starts come from the trace alone
    trial.folder = SCRATCH

    class Stub:
        pass

    def fresh_trial():
        trial.problems, trial.notes = [], []
        return trial

    # a fill whose first monitor symbol (count 5) does not align, then a second fill from count 40
    trial.checker = Stub()
    trial.checker.mon_occs = [np.array([[c, 0, 0, 0, 1, 0, 0, 0]]) for c in (5, 6, 7, 8, 40, 41)]
    trial.checker.mon_aligned = [(occ, tx) for occ, tx in zip(trial.checker.mon_occs, (None, 11, 12, 13, 20, 21))
                                 if tx is not None]
    expect(trial.fills() == [(5, 10), (40, 20)], f"fills found {trial.fills()}")
    fresh_trial().check_first_fill([(6, 11, 0, 1.0), (41, 21, 0, 1.0)])
    expect(not trial.problems, f"later fill symbols refused: {trial.problems}")
    for leak in ((5, 10, 0, 1.0), (40, 20, 0, 1.0), (5, None, 0, 0.3)):
        fresh_trial().check_first_fill([leak])
        expect(trial.problems, f"first stored symbol {leak} delivered without a problem")
    trial.checker.mon_occs, trial.checker.mon_aligned = [], []
    fresh_trial().check_first_fill([(6, 11, 0, 1.0)])
    expect(trial.problems, "no monitor symbols passed the first-fill check")

    # ACQ rounds the time to the last cell, which leads the first beat
    class Model:
        segments = [gen.Segment(0, 3, 1, 0, 30)]
        symbols = [(0, s) for s in range(30)]
    trial.model = Model()
    period = trial.period(0)
    trial.first_sample = 1000
    trial.trace = [(5000, 1, 0), (20000, 2, 0), (90000, 7, 0)]
    for value, beat, good in ((11, 11.3, True), (11, 11.52, True), (12, 11.52, True), (12, 11.4, False),
                              (11, 11.99, True), (10, 10.9, True), (10, 11.1, False), (0, None, True),
                              (5, None, False)):
        trial.regs = {"ACQ": value}
        delivered = [(5, 9, int(1000 + beat * period), 1.0)] if beat is not None else []
        fresh_trial().check_acq_register(delivered)
        expect(bool(trial.problems) != good, f"ACQ {value} against a first beat at {beat}: {trial.problems}")
    # after a return to search from tracking the count starts again
    trial.trace = [(5000, 1, 0), (20000, 2, 0), (90000, 7 | acq.LOCKED, 0), (20 * period, 2, 2)]
    trial.regs = {"ACQ": 9}
    fresh_trial().check_acq_register([(5, 9, int(1000 + 12 * period), 1.0),
                                      (30, 28, int(20 * period - 1024 + 9.2 * period), 1.0)])
    expect(not trial.problems, f"ACQ after a loss: {trial.problems}")

    # the limit counts received symbols, which a clock offset stretches or shortens
    for eps, tuner, first, good in ((-1e-4, 0, 13.9995, False), (-1e-4, 0, 13.998, True), (1e-4, 0, 14.001, True),
                                    (1e-4, 0, 14.002, False), (0.0, 13, 14.1, True)):
        trial.checks = {"acq_limit": 14}
        trial.model.genie = {"eps": eps}
        trial.model.config = {"afc_tuner": 1, "tuner_settle": tuner} if tuner else {}
        limit = trial.limit_periods()
        expect((first <= limit) == good, f"first valid symbol at {first} against a limit of {limit} at eps {eps}")

    # LOCKED set from cycle 50,000 to 90,000 in the polled trace
    trial.trace = [(1024, 0, 0), (50000, acq.LOCKED, 1), (90000, 0, 2)]
    trial.times = np.array([[3, 60000, 70000, 10]])
    fresh_trial().check_locked()
    expect(not trial.problems, f"symbol inside the lock refused: {trial.problems}")
    for first, last in ((20000, 30000), (45000, 60000), (80000, 95000)):
        trial.times = np.array([[3, first, last, 10]])
        fresh_trial().check_locked()
        expect(trial.problems, f"beats at {first} and {last} passed while unlocked")


def main():
    os.makedirs(SCRATCH, exist_ok=True)
    names = sys.argv[1:]
    failed = 0
    for function in TESTS:
        if names and function.__name__ not in names:
            continue
        started = time.time()
        try:
            function()
            status = "PASS"
        except Exception:
            status = "FAIL"
            failed += 1
            traceback.print_exc()
        print(f"{status}  {function.__name__} ({time.time() - started:.1f} s)", flush=True)
    print(f"{'PASS' if failed == 0 else 'FAIL'}: {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
