#!/usr/bin/env python3
"""Check the chain's output streams against a NumPy receiver on the same samples."""

import os
import sys
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from scv_model import params as P  # noqa: E402
from scv_model.interleave import deinterleave  # noqa: E402
from scv_model.mapping import mer_against, mer_db, soft_values  # noqa: E402
from scv_model.rx import Receiver, frequency_interpolate, profile_placement, temporal_interpolate  # noqa: E402
from scv_model.tables import Tables  # noqa: E402

MODE = 0
EQ_SCALE = 2.0 ** 9
METRIC_W = 24
HELD_SYMBOLS = 3
MER_TOLERANCE_DB = 0.5
MER_REGISTER_TOLERANCE_DB = 0.2
CONSTEL_NAME = {0: "QPSK", 1: "16-QAM", 2: "64-QAM"}
# the testbench programs CFG_CHEST.NOISE_SHIFT = 3 and the widest interpolator set
NOISE_SHIFT = 3
FI_SET = 3


def signed(values, width):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << (width - 1), values - (1 << width), values)


def read_rows(path, columns):
    if not os.path.isfile(path):
        raise FileNotFoundError(path)
    if os.path.getsize(path) == 0:
        return np.zeros((0, columns), dtype=np.int64)
    rows = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if rows.shape[1] != columns:
        raise ValueError(f"{path}: {rows.shape[1]} columns, expected {columns}")
    return rows


def read_pairs(path):
    out = {}
    with open(path) as handle:
        for line in handle:
            key, value = line.split()
            out[key] = int(value)
    return out


class Reference:
    """Floating-point receiver with the chain's own window positions and pilot history."""

    def __init__(self, expect, cmap, restarts):
        self.cmap = cmap
        N, K = P.FFT_SIZE[MODE], P.ACTIVE[MODE]
        guard = int(expect["guard"])
        Ng = P.guard_len(MODE, guard)
        S = int(expect["symbols"])
        lead = int(expect["lead"])
        samples = expect["samples"]
        y = samples[0] + 1j * samples[1]
        y *= np.exp(-2j * np.pi * int(expect["int_offset"]) * np.arange(y.shape[1]) / N)[None, :]
        sp_start = int(expect["sp_offset"])
        _, bins = P.carrier_bins(MODE)
        Y = np.empty((y.shape[0], S, K), dtype=complex)
        for s in range(S):
            begin = lead + s * (N + Ng) + Ng
            Y[:, s] = np.fft.fft(y[:, begin:begin + N], axis=1)[:, bins] / np.sqrt(N)
        cells = expect["cells"]
        data_mask = np.stack([cmap.data[(s + sp_start) % 4] for s in range(S)])
        H = np.empty_like(Y)
        grids = []
        for b in range(Y.shape[0]):
            pilots = np.zeros((S, K), dtype=complex)
            for s in range(S):
                sp = cmap.sp[(s + sp_start) % 4]
                pilots[s, sp] = Y[b, s, sp] / cmap.pilot_value[sp]
            grids.append(temporal_interpolate(pilots, cmap, sp_start, restarts))
        # one path at the window start
        centres, _ = profile_placement(grids, N, restarts, np.zeros(S), np.zeros(S))
        for b in range(Y.shape[0]):
            H[b] = frequency_interpolate(grids[b], K, N, centres, FI_SET)
        # Noise tracking and noise-weighted combining by the model's own rule
        segment = SimpleNamespace(constel=int(expect["constel"]), alpha=0)
        tracker = SimpleNamespace(noise_shift=NOISE_SHIFT, restarted_means=Receiver.restarted_means, offsets=Receiver.offsets,
                                  rise_dead_zone=Receiver.rise_dead_zone, excess=Receiver.excess)
        self.x, self.combined, _ = Receiver.track_noise(tracker, segment, cmap, Y, H, data_mask, restarts)
        self.restarts = restarts
        self.Y = Y
        self.data_mask = data_mask

    def csi(self, s):
        # a restart and the symbol after it are scaled by their own mean
        own = s == 0 or s in self.restarts or s - 1 in self.restarts
        reference = s if own else s - 1
        mean = self.combined[reference][self.data_mask[reference]].mean()
        return np.clip(np.floor(self.combined[s] * 64.0 / mean + 0.5), 0, 255)

    def tps_bit(self, s):
        product = np.sum(self.Y[:, s, self.cmap.tps_list] * np.conj(self.Y[:, s - 1, self.cmap.tps_list]))
        return int(product.real < 0)


def bit_errors(soft, bits):
    wrong = ((soft > 0) & (bits == 1)) | ((soft < 0) & (bits == 0))
    return wrong.sum() + 0.5 * (soft == 0).sum()


def check_case(folder):
    name = os.path.basename(os.path.normpath(folder))
    problems = []
    expect = np.load(os.path.join(folder, "expect.npz"))
    constel = int(expect["constel"])
    snr_db = float(expect["snr_db"])
    S = int(expect["symbols"])
    sp_start = int(expect["sp_offset"])
    ready_pct = int(expect["ready_pct"])
    tables = Tables(int(expect["table_seed"]))
    cmap = tables.maps[MODE]
    K, D, v = P.ACTIVE[MODE], P.DATA_CELLS[MODE], P.BITS_PER_CELL[constel]
    sim = read_pairs(os.path.join(folder, "sim.txt"))
    flush = int(expect["flush_symbol"])
    if flush >= 0:
        # the symbol leaving at the flush finishes, the two held, the one
        # entering and those still in flight before the next restart are lost
        first = sim.get("restart_symbol", -1)
        if first <= flush:
            problems.append(f"no restart symbol after the flush ({first})")
            first = flush + 1
        expected_counts = list(range(flush - HELD_SYMBOLS + 1)) + list(range(first, S - HELD_SYMBOLS))
        restarts = (0, first)
    else:
        expected_counts = list(range(S - HELD_SYMBOLS))
        restarts = (0,)
    reference = Reference(expect, cmap, restarts)

    if sim["errors"]:
        problems.append(f"testbench reported {sim['errors']} errors")
    with open(os.path.join(folder, "sim.log")) as handle:
        log = handle.read()
    if "Assertion failed" in log or "%Error" in log:
        problems.append("assertion or runtime error in sim.log")

    # Equalized cells, every active carrier of every symbol in order
    eq = read_rows(os.path.join(folder, "eq.txt"), 8)
    eq_cells = {}
    for count in np.unique(eq[:, 0]):
        rows = eq[eq[:, 0] == count]
        if len(rows) != K or np.any(rows[:, 1] != np.arange(K)):
            problems.append(f"eq symbol {count}: {len(rows)} cells, carriers not 0..K-1 in order")
            continue
        kind = cmap.kind((count + sp_start) % 4)
        if np.any(rows[:, 2] != kind):
            problems.append(f"eq symbol {count}: cell kinds differ from the map")
        if rows[0, 3] != 1 or rows[-1, 4] != 1 or rows[1:, 3].any() or rows[:-1, 4].any():
            problems.append(f"eq symbol {count}: first/last flags wrong")
        x = (signed(rows[:, 5], 12) + 1j * signed(rows[:, 6], 12)) / EQ_SCALE
        eq_cells[int(count)] = (x, rows[:, 7].astype(float))
    if sorted(eq_cells) != expected_counts:
        problems.append(f"eq symbols {sorted(eq_cells)}, expected {expected_counts}")

    # Monitor stream mirrors the eq output
    mon = read_rows(os.path.join(folder, "mon.txt"), 8)
    if len(mon) != len(eq) or np.any(mon[:, [0, 1]] != eq[:, [0, 1]]) or np.any(mon[:, 5:8] != eq[:, 5:8]):
        problems.append("monitor stream differs from the eq output")
    elif np.any(mon[:, 3]) or np.any(mon[:, 4] != (mon[:, 1] == K - 1)):
        problems.append("monitor gap or tlast flags wrong")

    # MER of the equalized data cells, per symbol
    mer_rtl, mer_model, mer_match = [], [], []
    for count, (x, _) in eq_cells.items():
        data = reference.data_mask[count]
        mer_rtl.append(mer_db(x[data], constel, 0))
        mer_model.append(mer_db(reference.x[count, data], constel, 0))
        mer_match.append(mer_against(x[data], reference.x[count, data]))
    mer_rtl_mean = float(np.mean(mer_rtl)) if mer_rtl else float("nan")
    mer_model_mean = float(np.mean(mer_model)) if mer_model else float("nan")
    if not abs(mer_rtl_mean - mer_model_mean) <= MER_TOLERANCE_DB:
        problems.append(f"eq MER {mer_rtl_mean:.2f} dB against the model's {mer_model_mean:.2f} dB")

    # MER results of the demapper against the same cells
    mer = read_rows(os.path.join(folder, "mer.txt"), 4)
    for count, value, _, _ in mer:
        if int(count) not in eq_cells:
            problems.append(f"MER result for symbol {count} without its cells")
            continue
        x, _ = eq_cells[int(count)]
        own = mer_db(x[reference.data_mask[count]], constel, 0)
        if abs(value / 16.0 - own) > MER_REGISTER_TOLERANCE_DB:
            problems.append(f"MER result of symbol {count}: {value / 16.0:.2f} dB, cells give {own:.2f} dB")
    if len(mer) != len(eq_cells):
        problems.append(f"{len(mer)} MER results for {len(eq_cells)} symbols")

    # Soft bits: whole symbols, values from the chain's own cells, hard decisions
    hp = read_rows(os.path.join(folder, "hp.txt"), 5)
    lp = read_rows(os.path.join(folder, "lp.txt"), 5)
    if len(lp):
        problems.append("LP port active without hierarchy")
    ends = np.nonzero(hp[:, 2])[0]
    if len(hp) and (len(ends) == 0 or ends[-1] != len(hp) - 1):
        problems.append("HP stream ends inside a symbol")
    packets = np.split(hp, ends[:-1] + 1) if len(ends) else []
    beats = D * v // 2
    errors = bits_total = 0
    model_errors = model_bits = 0
    soft_far = soft_total = 0
    near = compared = same_sign = strong_total = 0
    delivered = []
    previous = -1
    for packet in packets:
        count = int(packet[0, 0])
        drop = int(packet[0, 1])
        if len(packet) != beats or np.any(packet[:, 0] != count) or np.any(packet[:, 1] != drop):
            problems.append(f"HP symbol {count}: {len(packet)} beats of {beats}, or mixed tuser")
            continue
        if count <= previous:
            problems.append(f"HP symbol {count} after {previous}")
        lost = [c for c in expected_counts if previous < c < count]
        if drop != int(bool(lost)):
            problems.append(f"HP symbol {count} after {previous} with drop flag {drop}")
        previous = count
        delivered.append(count)
        soft = signed(packet[:, 3:5], 4).reshape(-1)
        bits = expect["payload"][count].reshape(-1)
        errors += bit_errors(soft, bits)
        bits_total += soft.size
        if count in eq_cells:
            x, csi = eq_cells[count]
            index = cmap.data_index[(count + sp_start) % 4]
            want = soft_values(x[index], csi[index], constel, 0, True)
            want = deinterleave(want, cmap.symperm, tables.bitperm, count % 2).reshape(-1)
            soft_far += int(np.sum(np.abs(want - soft) > 1))
            soft_total += soft.size
        index = cmap.data_index[(count + sp_start) % 4]
        model = soft_values(reference.x[count, index], reference.csi(count)[index], constel, 0, True)
        model = deinterleave(model, cmap.symperm, tables.bitperm, count % 2).reshape(-1)
        model_errors += bit_errors(model, bits)
        model_bits += model.size
        if count not in restarts:
            near += int(np.sum(np.abs(model - soft) <= 1))
            compared += soft.size
            strong = np.abs(model) >= 2
            same_sign += int(np.sum(np.sign(model[strong]) == np.sign(soft[strong])))
            strong_total += int(strong.sum())
    if soft_far:
        problems.append(f"{soft_far} of {soft_total} soft values off the demapper's rule by more than 1")
    if compared == 0 or near < 0.99 * compared or same_sign < 0.995 * strong_total:
        problems.append(f"soft values against the model: {near} of {compared} within 1, "
                        f"{same_sign} of {strong_total} strong ones of the same sign")
    ber = errors / bits_total if bits_total else float("nan")
    ber_model = model_errors / model_bits if model_bits else float("nan")
    if snr_db >= 30 and errors:
        problems.append(f"BER {ber:.2e} at {snr_db:.0f} dB")
    if not ber <= 1.3 * ber_model + 2e-4:
        problems.append(f"BER {ber:.2e} against the model's {ber_model:.2e}")

    # Delivery with and without FEC backpressure
    drops = sim["drops"]
    if ready_pct == 100:
        if delivered != expected_counts or drops:
            problems.append(f"delivered {delivered} with {drops} drops, expected {expected_counts}")
    else:
        missing = len(expected_counts) - len(delivered)
        if drops == 0 or missing != drops:
            problems.append(f"{missing} symbols missing, {drops} output-buffer drops")

    # TPS raw bits against the transmitted phase changes
    tps = read_rows(os.path.join(folder, "tps.txt"), 3)
    # a symbol that restarts the pilot store has no previous symbol to compare with
    tps_counts = [c for c in range(S) if c not in restarts]
    tps_checked = tps_wrong = 0
    for count in tps_counts:
        rows = tps[tps[:, 0] == count]
        if len(rows) != len(cmap.tps_list) or rows[-1, 2] != 1:
            problems.append(f"TPS symbol {count}: {len(rows)} cells")
            continue
        bit = int(signed(rows[:, 1], METRIC_W).sum() < 0)
        tps_checked += 1
        if bit != int(expect["tps_bits"][count]) and reference.tps_bit(count) == int(expect["tps_bits"][count]):
            tps_wrong += 1
    if tps_wrong or tps_checked < len(tps_counts):
        problems.append(f"TPS: {tps_wrong} wrong of {tps_checked}")

    return {
        "name": name,
        "constel": CONSTEL_NAME[constel],
        "snr": snr_db,
        "guard": P.GUARD_DIVISOR[int(expect["guard"])],
        "ready": ready_pct,
        "delivered": len(delivered),
        "drops": drops,
        "ber": ber,
        "ber_model": ber_model,
        "mer": mer_rtl_mean,
        "mer_model": mer_model_mean,
        "mer_match": float(np.mean(mer_match)) if mer_match else float("nan"),
        "tps": f"{tps_checked - tps_wrong}/{tps_checked}",
        "soft_near": near / compared if compared else float("nan"),
        "problems": problems,
    }



def main():
    results = []
    for folder in sys.argv[1:]:
        try:
            results.append(check_case(folder))
        except (OSError, ValueError, KeyError) as error:
            results.append({"name": os.path.basename(os.path.normpath(folder)), "problems": [f"unreadable: {error}"]})
    header = f"{'case':16} {'const':7} {'SNR':>4} {'GI':>4} {'rdy%':>4} {'sym':>3} {'drop':>4} " \
             f"{'BER':>9} {'BER mdl':>9} {'MER':>6} {'MER mdl':>7} {'vs mdl':>6} {'soft':>6} {'TPS':>5}"
    print(header)
    failed = 0
    for r in results:
        if "ber" in r:
            print(f"{r['name']:16} {r['constel']:7} {r['snr']:4.0f} 1/{r['guard']:<2} {r['ready']:4d} "
                  f"{r['delivered']:3d} {r['drops']:4d} {r['ber']:9.2e} {r['ber_model']:9.2e} "
                  f"{r['mer']:6.2f} {r['mer_model']:7.2f} {r['mer_match']:6.2f} {100 * r['soft_near']:5.1f}% "
                  f"{r['tps']:>5}")
        for problem in r["problems"]:
            print(f"  {r['name']}: FAIL {problem}")
        failed += bool(r["problems"])
    print(f"check_fd_chain: {len(results) - failed} of {len(results)} cases pass")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
