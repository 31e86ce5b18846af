"""Checks of combining with a dead, faded or interfered branch, switched on by keys in run.txt."""

import os

import numpy as np
from scipy import special

from . import fileio, rx
from .check_channel import delivered_by_count
from .clean import percentile_count
from .mapping import mer_against

# A monitor symbol of the reference run is placed on the transmitted symbol its
# data cells match best, as the checker places the main run's on the model's cells
ALIGN_CELL_DB = 6.0
# carriers this close to the ADC's 0 Hz carry part of the DC loop's estimate
DC_REACH = 2
# one-sided 99 % point of a normal scatter
NORMAL_99 = 2.326


def sent_cells(model, tx):
    index, s = model.symbols[tx]
    return model.tx[index]["cells"][s]


def data_of(model, tx, carriers):
    seg, s = model.segment_of(tx)
    return model.tables.maps[seg.mode].data[seg.phase(s)][carriers]


def cell_errors(model, occ, tx):
    """Carriers, error powers and sent powers of a monitor symbol's data cells."""
    carriers = occ[:, 1]
    data = data_of(model, tx, carriers)
    cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
    sent = sent_cells(model, tx)[carriers[data]]
    return carriers[data], np.abs(cells - sent) ** 2, np.abs(sent) ** 2


def sent_mer_db(model, occ, tx):
    _, error, power = cell_errors(model, occ, tx)
    return 10 * np.log10(power.sum() / max(error.sum(), 1e-30))


def first_occurrences(checker):
    out = {}
    for occ, tx in checker.mon_aligned:
        out.setdefault(tx, occ)
    return out


# Case 1: every hard decision

def check_hard_decisions(checker):
    """Wrong signs among the soft values of every delivered symbol.

    A QPSK decision fails when the error on its axis exceeds the point's
    distance 1/sqrt(2) from the boundary. At the model's cell MER M (a power
    ratio) of the same symbol, that has the probability Q(sqrt(M)) per bit,
    about 1e-139 at 28 dB. The count may reach the 99th percentile of a
    Poisson count with that mean, which is 0 unless a delivered symbol's MER
    lies below about 13 dB. Zero soft values are counted and printed only,
    because a zero is no decision and the block may set one on a carrier it
    weighs down.
    """
    model = checker.model
    symbols = delivered_by_count(checker)
    if not symbols:
        return checker.report.add("hard decisions", False, "no whole delivered symbol")
    bad, wrong_total, zero_total, bits_total, expected = [], 0, 0, 0, 0.0
    for occ, tx in symbols:
        odd = checker.odd(occ[0, 0])
        values = occ[:, 3:5].reshape(-1)
        sent = model.bits(tx, odd)[0]
        wrong = int(np.sum((values != 0) & ((values < 0) != (sent == 1))))
        expected += len(sent) * 0.5 * special.erfc(np.sqrt(10 ** (model.mer(tx) / 10) / 2))
        wrong_total += wrong
        zero_total += int(np.sum(values == 0))
        bits_total += len(sent)
        if wrong:
            bad.append(f"{tx}: {wrong}")
    allowed = percentile_count(expected)
    detail = (f"{len(symbols)} delivered symbols, {bits_total} bits, {wrong_total} wrong (expected "
              f"{expected:.1e}, allowed {allowed}), {zero_total} soft values of 0")
    if bad:
        detail += "; wrong in " + ", ".join(bad)
    return checker.report.add("hard decisions", wrong_total <= allowed, detail)


# Case 2: the faded run against the same stimulus with the faded branch dead

def split_monitor(rows):
    cuts = np.flatnonzero((rows[:-1, 4] != 0) | (rows[1:, 0] != rows[:-1, 0])) + 1
    return np.split(rows, cuts)


def reference_symbols(checker, folder):
    """Monitor symbols of the reference run by transmitted symbol, and a reason when it cannot be used."""
    try:
        rows = fileio.read_table(os.path.join(folder, "mon.txt"), 8, allow_empty=False)
        _, _, _, _, tx = fileio.load_model(os.path.join(folder, "model.npz"))
        rf = fileio.read_rf(os.path.join(folder, "rf.txt"))
    except (fileio.FileError, OSError) as err:
        return None, f"reference run: {err}"
    same_cells = len(tx) == len(checker.model.tx) and all(
        np.array_equal(a["cells"], b["cells"]) for a, b in zip(tx, checker.model.tx))
    if not same_cells or len(rf) != len(checker.rf) or not np.array_equal(rf[:, 0], checker.rf[:, 0]):
        return None, "reference run differs in its transmitted cells or in branch 0"
    model = checker.model
    found = {}
    for occ in split_monitor(rows):
        best, best_tx = ALIGN_CELL_DB, None
        for tx_index in range(model.counted):
            carriers = occ[:, 1]
            if carriers.max() >= len(sent_cells(model, tx_index)):
                continue
            data = data_of(model, tx_index, carriers)
            if data.sum() < 16:
                continue
            cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
            score = mer_against(cells, sent_cells(model, tx_index)[carriers[data]])
            if score > best:
                best, best_tx = score, tx_index
        if best_tx is not None:
            found.setdefault(best_tx, occ)
    return found, None


def check_against_reference(checker):
    """Each delivered symbol's MER within a margin of the same symbol in the run with the faded branch dead.

    The two runs share branch 0's samples, so only symbols on the monitor of
    both can be compared. A delivered symbol missing from the reference run is
    listed, and at least min_symbols must be compared.
    """
    name = "MER against the dead branch"
    margin = checker.model.run["reference_margin_cdb"] / 100.0
    need = checker.model.run["min_symbols"]
    if not checker.reference:
        return checker.report.add(name, False, "no reference run given (--reference)")
    reference, reason = reference_symbols(checker, checker.reference)
    if reason:
        return checker.report.add(name, False, reason)
    own = first_occurrences(checker)
    rows, missing = [], []
    for _, tx in sorted(delivered_by_count(checker), key=lambda pair: pair[1]):
        if tx not in own or tx not in reference:
            missing.append(tx)
            continue
        rows.append((tx, sent_mer_db(checker.model, own[tx], tx), sent_mer_db(checker.model, reference[tx], tx)))
    apart = [f"{tx}: {faded:.2f} against {dead:.2f}" for tx, faded, dead in rows if abs(faded - dead) > margin]
    ok = len(rows) >= need and not apart
    detail = (f"{len(rows)} delivered symbols compared (at least {need}), limit {margin:.2f} dB either way; "
              + " ".join(f"{tx}:{faded:.2f}/{dead:.2f}" for tx, faded, dead in rows))
    if apart:
        detail += "; beyond the limit: " + "; ".join(apart)
    if missing:
        detail += f"; delivered but not on the reference run's monitor: {missing}"
    return checker.report.add(name, ok, detail)


# Case 3: tones on carriers of the branch with the lower noise

def check_tone_carriers(checker):
    """MER of the hit carriers over the delivered symbols after the first, against equal-weight combining.

    Equal weights are what the block combines with when it weighs both
    branches by 1 after the AGC has brought each to the same total power. On
    the model's samples, whose tuner gain is divided out, that is a weight of
    1 / P_b for the received power P_b of branch b. We combine the model's own
    received cells and channel estimates with these weights, so the reference
    carries the channel-estimation noise and the noise of the same samples as
    the block's cells. The block's loss beyond the model is taken from the
    clean carriers and added. The limit lies below that reference by a margin
    for the scatter that the block's own differences from the model leave on
    a few hundred cells. The row also prints what the stimulus alone predicts
    for both combiners.
    """
    name = "tone carriers against equal weights"
    model = checker.model
    chan = model.case["channel"]
    tones = chan["tones"]
    count = model.run["tone_symbols"]
    delivered = sorted(tx for _, tx in delivered_by_count(checker))
    own = first_occurrences(checker)
    used = [tx for tx in delivered[1:] if tx in own][:count]
    if len(used) < count:
        return checker.report.add(name, False, f"{len(used)} delivered symbols after the first on the monitor, "
                                               f"{count} needed")

    hit_carriers = np.array(tones["carriers"])
    weight = 1 / np.mean(np.abs(checker.rf[model.starts[0]:]) ** 2, axis=0)
    errors = {key: [] for key in ("hit", "clean", "equal", "model clean", "difference")}
    for tx in used:
        result, s = model.result_of(tx)
        seg = result.segment
        occ = own[tx]
        carriers = occ[:, 1]
        data = data_of(model, tx, carriers)
        if not np.all(np.isin(hit_carriers, carriers[data])):
            return checker.report.add(name, False, f"a hit carrier is not a data carrier in symbol {tx}")
        carriers = carriers[data]
        cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
        sent = sent_cells(model, tx)[carriers]
        equal, _ = rx.combine(result.Y[:, s], result.H[:, s], weight[:, None])
        hit = np.isin(carriers, hit_carriers)
        clean = ~hit & (np.abs(carriers - ((seg.K - 1) // 2 - chan["freq_offset"])) > DC_REACH)
        errors["hit"].append(np.abs(cells[hit] - sent[hit]) ** 2)
        errors["equal"].append(np.abs(equal[carriers[hit]] - sent[hit]) ** 2)
        errors["clean"].append(np.abs(cells[clean] - sent[clean]) ** 2)
        errors["model clean"].append(np.abs(result.x[s, carriers[clean]] - sent[clean]) ** 2)
        errors["difference"].append(np.abs(cells[clean] - result.x[s, carriers[clean]]) ** 2)
    mean = {key: np.concatenate(value).mean() for key, value in errors.items()}
    cells_hit = sum(len(e) for e in errors["hit"])

    # A block that combines with equal weights differs from the model's cells by
    # errors of the measured difference power, which scatter the hit carriers'
    # mean error by sqrt(2 E D / n) through the cross term
    reference = mean["equal"] + max(mean["clean"] - mean["model clean"], 0.0)
    scatter = np.sqrt(2 * reference * mean["difference"] / cells_hit)
    margin = 10 * np.log10(1 + NORMAL_99 * scatter / reference)

    # the same from the stimulus alone: signal power gain a_b, noise n per
    # carrier, tone power t_b, weights w_b, error sum w^2 a (n + t) / (sum w a)^2
    noise = 10 ** (-chan["snr_db"] / 10)
    gain = 10 ** (np.array(chan["branch_gain_db"]) / 10)
    tone = np.array([10 ** (tones["carrier_db"] / 10) * noise * (b in tones["branches"])
                     for b in range(len(gain))])
    predicted_equal = np.sum(weight ** 2 * gain * (noise + tone)) / np.sum(weight * gain) ** 2
    predicted_mrc = 1 / np.sum(gain / (noise + tone))

    def db(error):
        return -10 * np.log10(error)

    limit = db(reference) - margin
    return checker.report.add(name, db(mean["hit"]) >= limit,
                              f"hit carriers {db(mean['hit']):.2f} dB over {cells_hit} cells of {len(used)} "
                              f"symbols ({used[0]} to {used[-1]}), equal weights on the same samples "
                              f"{db(mean['equal']):.2f} dB, limit {limit:.2f} dB (block's clean-carrier loss "
                              f"beyond the model {db(mean['model clean']) - db(mean['clean']):+.2f} dB, margin "
                              f"{margin:.2f} dB); clean carriers {db(mean['clean']):.2f} dB, model "
                              f"{db(mean['model clean']):.2f} dB; from the stimulus alone equal weights "
                              f"{db(predicted_equal):.2f} dB and maximal-ratio {db(predicted_mrc):.2f} dB "
                              f"before estimation noise")


def finish(checker):
    run = checker.model.run
    if run.get("hard_decisions", 0):
        check_hard_decisions(checker)
    if run.get("reference_margin_cdb", 0):
        check_against_reference(checker)
    if run.get("tone_symbols", 0):
        check_tone_carriers(checker)
