"""Checks of combining with a dead, faded or interfered branch, switched on by keys in run.txt."""

import os

import numpy as np
from scipy import special

from . import fileio, rx
from . import params as P
from .check_channel import delivered_by_count, occurrences
from .clean import percentile_count
from .interleave import deinterleave
from .mapping import mer_against

# A monitor symbol of the reference run is placed on the transmitted symbol its
# data cells match best, as the checker places the main run's on the model's cells
ALIGN_CELL_DB = 6.0
# carriers this close to the ADC's 0 Hz carry part of the DC loop's estimate
DC_REACH = 2
# one-sided and two-sided 99 % points of a normal scatter
NORMAL_99 = 2.326
NORMAL_99_TWO_SIDED = 2.576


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


def reference_symbols(checker, folder, shared=0):
    """Monitor symbols of the reference run by transmitted symbol, and a reason when it cannot be used.

    The reference run must carry the same transmitted cells and the same
    samples on the shared branch.
    """
    try:
        rows = fileio.read_table(os.path.join(folder, "mon.txt"), 8, allow_empty=False)
        _, _, _, _, tx = fileio.load_model(os.path.join(folder, "model.npz"))
        rf = fileio.read_rf(os.path.join(folder, "rf.txt"))
    except (fileio.FileError, OSError) as err:
        return None, f"reference run: {err}"
    same_cells = len(tx) == len(checker.model.tx) and all(
        np.array_equal(a["cells"], b["cells"]) for a, b in zip(tx, checker.model.tx))
    if not same_cells or len(rf) != len(checker.rf) or not np.array_equal(rf[:, shared], checker.rf[:, shared]):
        return None, f"reference run differs in its transmitted cells or in branch {shared}"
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


# Case 3: a faded antenna against the same draw with that antenna dead

# A symbol's bit errors, a soft value of 0 counted as half an error, may reach
# the 99th percentile of a Poisson count whose mean is 1.3 times what the QPSK
# metric gives at the symbol's MER with every CSI value 15 % below the mean of
# 64, the allowances of the zero-soft and BER rows of the model cases
ZERO_CSI = 0.85 * 64
ZERO_RATIO = 1.3
# With either antenna dead, carriers up to 2.5 from the ADC's 0 Hz read a CSI
# of 1 to 17 on some draws, because the DC loop takes part of their content,
# so the count leaves out those within three
ZERO_DC_REACH = 3


def qpsk_soft_shares(mer_db, csi, soft4):
    """Shares of QPSK soft values that round to 0 and that take the wrong sign, at a MER and one CSI value.

    On the grid of spacing 2 the points lie at +-1 on each axis, and at a MER
    M (a power ratio) with the error spread evenly over the cells the
    coordinate u scatters with the variance 1/M. The soft value is u CSI/64,
    times 2 for 4-bit soft bits, rounded half away from zero, so it reads 0
    while abs(u) stays below 16/CSI (32/CSI for 3-bit).
    """
    edge = 0.5 * 64.0 / (csi * (2.0 if soft4 else 1.0))
    sigma = 10 ** (-mer_db / 20)
    zero = special.ndtr((edge - 1) / sigma) - special.ndtr((-edge - 1) / sigma)
    return float(zero), float(special.ndtr((-edge - 1) / sigma))


def rate_readings(folder):
    """Cycles and RATE in ppm of every change that the testbench logged.

    RATE is the resampler's step less 2 in 2^-30 of a sample of the 2x
    stream, so 1 ppm of the step is 2^31 / 10^6 LSB.
    """
    rows = fileio.read_table(os.path.join(folder, "rate.txt"), 2, allow_empty=False)
    words = np.where(rows[:, 1] >= 1 << 31, rows[:, 1] - (1 << 32), rows[:, 1])
    return rows[:, 0], words / float(1 << 31) * 1e6


def largest_rate(folder):
    cycles, ppm = rate_readings(folder)
    worst = int(np.argmax(np.abs(ppm)))
    return float(ppm[worst]), int(cycles[worst])


def hp_by_count(folder):
    rows = fileio.read_table(os.path.join(folder, "hp.txt"), 5)
    return {int(occ[0, 0]): occ for occ in occurrences(rows)}


def soft_carriers(model, tx, odd):
    """Carrier of every soft value of a non-hierarchical symbol, in the order of the HP stream."""
    result, s = model.result_of(tx)
    seg = result.segment
    index = result.cmap.data_index[seg.phase(s)]
    cells = np.repeat(index[:, None], P.BITS_PER_CELL[seg.constel], axis=1)
    return deinterleave(cells, result.cmap.symperm, result.bitperm, odd).reshape(-1)


def against_dead(checker, folder, faded, spec, first_cycle=0):
    """A faded run against the run of the same draw with the faded antenna dead.

    Every delivered symbol's MER on the monitor must reach that of the same
    transmitted symbol in the dead run less spec["mer_db"]. The largest RATE
    reading of the whole run may exceed the dead run's largest magnitude by
    spec["rate_ppm"] at most, because no clock offset is sent. The bit
    errors of every delivered symbol, a soft value of 0 as half an error, are
    held to the QPSK metric at the symbol's own MER (see ZERO_CSI), the
    carriers next to the ADC's 0 Hz left out. Returns the misses, one line each, and the notes, with times in
    periods from first_cycle.
    """
    misses, notes = [], []
    reference, reason = reference_symbols(checker, folder, shared=1 - faded)
    if reason:
        return [reason], notes
    model = checker.model
    own = first_occurrences(checker)
    dead_hp = hp_by_count(folder)
    delivered = sorted(delivered_by_count(checker), key=lambda pair: pair[1])
    if not delivered:
        return ["no whole delivered symbol"], notes

    # MER and soft values of 0, symbol by symbol
    rows = []
    for occ, tx in delivered:
        if tx not in own:
            misses.append(f"symbol {tx}: delivered without a monitor symbol")
            continue
        odd = checker.odd(occ[0, 0])
        carriers = soft_carriers(model, tx, odd)
        away = away_from_dc(model, tx, carriers, ZERO_DC_REACH)
        values = occ[:, 3:5].reshape(-1)
        zero = values == 0
        zeros = int(np.sum(zero & away))
        wrong = int(np.sum(away & ~zero & ((values < 0) != (model.bits(tx, odd)[0] == 1))))
        errors = wrong + 0.5 * zeros
        mer = sent_mer_db(model, own[tx], tx)
        zero_share, wrong_share = qpsk_soft_shares(mer, ZERO_CSI, checker.soft4)
        predicted = int(away.sum()) * (wrong_share + 0.5 * zero_share)
        allowed = percentile_count(ZERO_RATIO * predicted)
        dead = reference.get(tx)
        dead_mer = sent_mer_db(model, dead, tx) if dead is not None else None
        dead_zeros = None
        if dead is not None and int(dead[0, 0]) in dead_hp:
            dead_values = dead_hp[int(dead[0, 0])][:, 3:5].reshape(-1)
            if len(dead_values) == len(carriers):
                dead_zeros = int(np.sum((dead_values == 0) & away))
        text = (f"{tx}: {mer:.2f} dB" + (f" against {dead_mer:.2f} dB dead" if dead_mer is not None else "")
                + f", {zeros} zeros and {wrong} wrong signs of {int(away.sum())} (allowed {allowed} errors, "
                + (f"dead run {dead_zeros} zeros" if dead_zeros is not None else "not delivered dead")
                + f", {int(np.sum(zero & ~away))} more zeros next to 0 Hz)")
        rows.append(text)
        if dead_mer is None:
            misses.append(f"symbol {tx}: not on the dead run's monitor, so its MER cannot be compared")
        elif mer < dead_mer - spec["mer_db"]:
            misses.append(f"symbol {tx}: MER {mer:.2f} dB, dead run {dead_mer:.2f} dB, limit "
                          f"{dead_mer - spec['mer_db']:.2f} dB")
        if errors > allowed:
            csi = dict(zip(own[tx][:, 1].tolist(), own[tx][:, 7].tolist()))
            hit = sorted(set(carriers[zero & away].tolist()))
            misses.append(f"symbol {tx}: {errors:g} bit errors ({zeros} soft values of 0 as half errors, {wrong} "
                          f"wrong signs) in {int(away.sum())} at {mer:.2f} dB, the metric predicts "
                          f"{predicted:.1e} (allowed {allowed})"
                          + (f", dead run {dead_zeros} zeros" if dead_zeros is not None else "")
                          + "; carrier:CSI " + " ".join(f"{k}:{csi.get(k, '?')}" for k in hit)
                          + f", symbol mean {own[tx][own[tx][:, 2] == 0, 7].mean():.1f}")
    notes.append("delivered symbols (transmitted symbol: MER, soft values away from 0 Hz): "
                 + "; ".join(rows))

    # RATE over the whole run
    try:
        faded_rate, faded_at = largest_rate(checker.folder)
        dead_rate, _ = largest_rate(folder)
    except fileio.FileError as err:
        return misses + [f"RATE log: {err}"], notes
    period = model.period_cycles()
    limit = abs(dead_rate) + spec["rate_ppm"]
    at = (faded_at - first_cycle) / period
    notes.append(f"RATE largest {faded_rate:+.3f} ppm at {at:.2f} periods, dead run {dead_rate:+.3f} ppm, "
                 f"limit {limit:.3f} ppm")
    if abs(faded_rate) > limit:
        misses.append(f"RATE reads {faded_rate:+.3f} ppm at {at:.2f} periods, dead run within "
                      f"{abs(dead_rate):.3f} ppm, limit {limit:.3f} ppm")
    return misses, notes


# Case 4: tones on carriers of the branch with the lower noise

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


# One branch dead: CSI of every data cell

def csi_close(observed, expected):
    """Cells within the tolerance of the CSI row, max(8, 15 %) of the model's value."""
    return np.abs(observed - expected) <= np.maximum(8, 0.15 * expected)


def away_from_dc(model, tx, carriers, reach=DC_REACH):
    """Carriers further from the ADC's 0 Hz than reach."""
    seg, _ = model.segment_of(tx)
    return np.abs(carriers - ((seg.K - 1) // 2 - model.case["channel"]["freq_offset"])) > reach


def check_csi_every_cell(checker):
    """CSI of every data cell of every delivered symbol against the model's.

    The two data carriers next to the ADC's 0 Hz are left out, because the
    block's DC loop takes part of their content and the model has no DC loop.
    """
    name = "CSI of every data cell"
    model = checker.model
    own = first_occurrences(checker)
    delivered = sorted(tx for _, tx in delivered_by_count(checker))
    unseen = [tx for tx in delivered if tx not in own]
    misses, cells_total = [], 0
    for tx in delivered:
        if tx not in own:
            continue
        result, s = model.result_of(tx)
        occ = own[tx]
        carriers = occ[:, 1]
        data = data_of(model, tx, carriers) & away_from_dc(model, tx, carriers)
        observed = occ[data, 7]
        expected = result.csi[s, carriers[data]]
        cells_total += int(data.sum())
        far = ~csi_close(observed, expected)
        misses += [(tx, int(k), int(rtl), int(ref))
                   for k, rtl, ref in zip(carriers[data][far], observed[far], expected[far])]
    compared = len(delivered) - len(unseen)
    ok = compared >= model.run["min_symbols"] and not misses and not unseen
    detail = (f"{cells_total} data cells of {compared} delivered symbols (at least {model.run['min_symbols']}), "
              f"{len(misses)} outside max(8, 15 %) of the model")
    if misses:
        detail += "; symbol:carrier CSI/model " + " ".join(f"{tx}:{k} {rtl}/{ref}" for tx, k, rtl, ref in misses[:24])
        detail += " ..." if len(misses) > 24 else ""
    if unseen:
        detail += f"; delivered without a monitor symbol: {unseen}"
    return checker.report.add(name, ok, detail)


# Mean CSI of each symbol under frequency-selective fading

def check_csi_scale(checker):
    """Each delivered symbol's mean data-cell CSI against the model's mean over the same cells.

    The allowed ratio comes from the model's own scatter. The mean CSI of each
    symbol over its even and over its odd data cells differ by twice the
    standard error of the whole mean, and we pool that over the delivered
    symbols. The block's mean may then lie off the model's by the two-sided
    99 % point of the difference of two means that each carry this scatter.
    """
    name = "CSI scale against the model"
    model = checker.model
    own = first_occurrences(checker)
    delivered = sorted(tx for _, tx in delivered_by_count(checker))
    unseen = [tx for tx in delivered if tx not in own]
    rows, halves = [], []
    for tx in delivered:
        if tx not in own:
            continue
        result, s = model.result_of(tx)
        occ = own[tx]
        carriers = occ[:, 1]
        data = data_of(model, tx, carriers)
        expected = result.csi[s, carriers[data]].astype(float)
        rows.append((tx, occ[data, 7].mean(), expected.mean()))
        even, odd = expected[0::2].mean(), expected[1::2].mean()
        halves.append((even - odd) / (even + odd))
    if len(rows) < model.run["min_symbols"]:
        return checker.report.add(name, False, f"{len(rows)} delivered symbols on the monitor, "
                                               f"{model.run['min_symbols']} needed")
    scatter = np.sqrt(np.mean(np.square(halves)))
    limit = NORMAL_99_TWO_SIDED * np.sqrt(2) * scatter
    apart = [(tx, rtl, ref) for tx, rtl, ref in rows if abs(rtl / ref - 1) > limit]
    detail = (f"{len(rows)} delivered symbols, limit {100 * limit:.1f} % (model's scatter of a symbol mean "
              f"{100 * scatter:.2f} %); CSI/model " + " ".join(f"{tx}:{rtl:.1f}/{ref:.1f}" for tx, rtl, ref in rows))
    if apart:
        detail += "; beyond the limit: " + " ".join(f"{tx} ({100 * (rtl / ref - 1):+.1f} %)" for tx, rtl, ref in apart)
    if unseen:
        detail += f"; delivered without a monitor symbol: {unseen}"
    return checker.report.add(name, not apart and not unseen, detail)


def finish(checker):
    run = checker.model.run
    if run.get("hard_decisions", 0):
        check_hard_decisions(checker)
    if run.get("reference_margin_cdb", 0):
        check_against_reference(checker)
    if run.get("tone_symbols", 0):
        check_tone_carriers(checker)
    if run.get("csi_every_cell", 0):
        check_csi_every_cell(checker)
    if run.get("csi_scale", 0):
        check_csi_scale(checker)
