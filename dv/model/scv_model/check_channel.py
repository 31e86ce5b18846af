"""Checks of the channel, monitoring and reconfiguration cases, switched on by keys in run.txt."""

import os

import numpy as np

from . import fileio, rx
from . import params as P
from .clean import percentile_count
from .mapping import mer_db, soft_values

CELL_MER_DB = 0.3
MER_REG_DB = 0.5
# hit carriers: within this many carriers of the CW frequency
CW_REACH = 2
# CSI of the hit carriers against the mean of every data cell once tracking has settled
CW_CSI_RATIO = 0.6
# The hit carriers hold a few dozen cells, so their MER is compared with a wider margin
# than a whole symbol's
CW_MER_DB = 1.0
CSI_FRACTION = 0.95
WIDEST_SET = 3
WINDOW_STEP = 16
IRQ_OUTBUF_DROP = 1 << 5
IRQ_MON_DROP = 1 << 6


def count_to_tx(checker):
    """Map a symbol count to a transmitted symbol through the nearest aligned monitor symbol."""
    pairs = sorted((int(occ[0, 0]), tx) for occ, tx in checker.mon_aligned)
    if not pairs:
        return lambda count: None
    counts = np.array([c for c, _ in pairs])
    offsets = np.array([(c - tx) % 65536 for c, tx in pairs])

    def lookup(count):
        tx = (int(count) - int(offsets[np.argmin(np.abs(counts - int(count)))])) % 65536
        return tx if tx < len(checker.model.symbols) else None
    return lookup


def symbol_log(checker):
    """Per-symbol register reads: cycle, count, MER, CYCLES, SPREAD, STATUS, torn."""
    path = checker.path("symbols.txt")
    if not os.path.exists(path):
        return None
    rows = fileio.read_table(path, 7)
    return rows[(rows[:, 6] == 0) & (rows[:, 2] > 0)] if len(rows) else rows


def isi_free_half(checker, tx):
    """Half the span free of intersymbol interference for symbol tx, around the model's centred window."""
    seg, _ = checker.model.segment_of(tx)
    delays = checker.model.genie["path_delays"]
    return (seg.Ng - (delays.max() - delays.min())) / 2


def check_windows(checker):
    """Every delivered symbol's window inside the span free of intersymbol interference."""
    delivered = sorted(tx for tx in checker.windows if tx in checker.delivered_tx)
    outside = []
    worst, limit = 0.0, None
    for tx in delivered:
        offset, half = checker.windows[tx], isi_free_half(checker, tx)
        limit = half if limit is None else min(limit, half)
        worst = max(worst, abs(offset))
        if abs(offset) > half:
            outside.append(f"{tx} at {offset:+.1f}")
    unplaced = sorted(checker.delivered_tx - set(delivered))
    ok = bool(delivered) and not outside and not unplaced
    detail = (f"largest window offset {worst:.1f} samples from the centre of the ISI-free span, "
              f"limit {limit if limit is not None else 0:.1f}, {len(delivered)} delivered symbols")
    if outside:
        detail += f"; outside: {', '.join(outside)}"
    if unplaced:
        detail += f"; delivered without a monitor symbol to place the window: {unplaced}"
    checker.report.add("window on the first path", ok, detail)


def miss_reason(checker, tx, on_monitor, flagged):
    """Why a counted symbol after the first delivered one did not leave."""
    if tx not in on_monitor:
        return "never reached the equalizer"
    offset = checker.windows.get(tx)
    if checker.model.run.get("window_isi_free", 0) and offset is not None \
            and abs(offset) > isi_free_half(checker, tx):
        return f"window {offset:+.1f} outside the ISI-free span"
    if tx in checker.restarts:
        return "first symbol out of the data delay after a restart"
    if tx in flagged:
        return "dropped at the output buffer"
    return "refused by its delivery verdict"


def check_after_first(checker):
    """Share of the counted symbols after the first delivered one that leave the block."""
    run = checker.model.run
    delivered = sorted(tx for tx in checker.delivered_tx if tx < checker.model.counted)
    if not delivered:
        return checker.report.add("delivered after the first", False, "nothing delivered")
    later = checker.model.counted - 1 - delivered[0]
    left = len(delivered) - 1
    share = left / later if later else 0.0
    on_monitor = {tx for _, tx in checker.mon_aligned}
    # a symbol dropped at the output buffer shows as the drop flag on the next delivered one
    flagged, previous = set(), -1
    for occ in occurrences(checker.hp):
        tx, _ = checker.align_soft(occ, 0)
        if tx is None:
            continue
        if occ[0, 1] == 1:
            flagged |= set(range(previous + 1, tx))
        previous = tx
    misses = [f"{tx} {miss_reason(checker, tx, on_monitor, flagged)}"
              for tx in range(delivered[0] + 1, checker.model.counted) if tx not in checker.delivered_tx]
    ok = left >= run["after_first_min"] and share * 100 >= run["after_first_pct"]
    detail = (f"{left} of {later} symbols after transmitted symbol {delivered[0]} ({share:.1%}, "
              f"at least {run['after_first_pct']} % and {run['after_first_min']} symbols)")
    if misses:
        detail += "; missed: " + "; ".join(misses)
    checker.report.add("delivered after the first", ok, detail)


def check_first_fill(checker):
    """The first stored symbol of every fill leaves the equalizer but never the soft-bit ports."""
    firsts = sorted(checker.restarts)
    delivered = [tx for tx in firsts if tx in checker.delivered_tx]
    ok = bool(firsts) and not delivered
    detail = f"first symbols of {len(firsts)} fills: {firsts or 'none on the monitor'}"
    if delivered:
        detail += f"; delivered: {delivered}"
    checker.report.add("first fill symbol refused", ok, detail)


def check_window_energy(checker):
    """Echo longer than the guard: the window settles where the guard-length span holds most power."""
    genie = checker.model.genie
    delays, gains = genie["path_delays"], genie["path_gains"]
    seg = checker.model.segments[0]
    energy = [gains[(delays >= a) & (delays <= a + seg.Ng)].sum() for a in delays]
    start = delays[int(np.argmax(energy))]
    target = start + seg.Ng - checker.model.receiver.base(0)
    last = [checker.windows[tx] for tx in sorted(checker.windows)[-3:]]
    worst = max((abs(w - target) for w in last), default=None)
    checker.report.add("window on the strongest guard span", worst is not None and worst <= WINDOW_STEP,
                       f"last windows {' '.join(f'{w:+.1f}' for w in last)}, target {target:+.1f}, "
                       f"limit one step of {WINDOW_STEP} samples")


def check_cw(checker):
    model = checker.model
    seg = model.segments[0]
    spacing = P.OFDM_RATE / seg.N
    centre = (model.genie["cw_hz"] - model.genie["freq_offset_hz"]) / spacing + (seg.K - 1) // 2
    settle = model.run.get("cw_settle", 0)
    first = min((tx for _, tx in checker.mon_aligned), default=None)
    csi_hit, csi_all, csi_model, rtl, ref = [], [], [], [], []
    for occ, tx in checker.mon_aligned:
        if tx < first + settle:
            continue
        result, s = model.result_of(tx)
        carriers = occ[:, 1]
        data = result.cmap.data[result.segment.phase(s)][carriers]
        hit = data & (np.abs(carriers - centre) <= CW_REACH)
        csi_all.append(occ[data, 7])
        csi_hit.append(occ[hit, 7])
        csi_model.append(result.csi[s, carriers[hit]])
        rtl.append((occ[hit, 5] + 1j * occ[hit, 6]) / 512.0)
        ref.append(result.x[s, carriers[hit]])
    if not rtl or not np.concatenate(rtl).size:
        return checker.report.add("CW carriers", False, "no data cell on a hit carrier after settling")
    hit_mean = np.concatenate(csi_hit).mean()
    all_mean = np.concatenate(csi_all).mean()
    rtl_csi, model_csi = np.concatenate(csi_hit), np.concatenate(csi_model)
    close = np.mean(np.abs(rtl_csi - model_csi) <= np.maximum(8, 0.15 * model_csi))
    checker.report.add("CW carriers CSI", hit_mean <= CW_CSI_RATIO * all_mean and close >= CSI_FRACTION,
                       f"mean CSI {hit_mean:.1f} on {np.concatenate(csi_hit).size} hit data cells (model "
                       f"{np.concatenate(csi_model).mean():.1f}), every data cell {all_mean:.1f}, "
                       f"limit {CW_CSI_RATIO} of it; {close:.3f} within max(8, 15%) of the model")
    rtl_mer = mer_db(np.concatenate(rtl), seg.constel, seg.alpha)
    model_mer = mer_db(np.concatenate(ref), seg.constel, seg.alpha)
    checker.report.add("CW carriers cells", rtl_mer >= model_mer - CW_MER_DB,
                       f"MER on hit carriers RTL {rtl_mer:.2f} dB, model {model_mer:.2f} dB, "
                       f"limit model - {CW_MER_DB} dB")


def check_fade(checker, log, lookup):
    run = checker.model.run
    first, last, recover = run["fade_first"], run["fade_last"], run.get("recover", 4)
    sets = [((int(row[4]) >> 12) & 3, lookup(row[1])) for row in log] if log is not None else []
    sets = [(fi, tx) for fi, tx in sets if tx is not None]
    wide_before = any(fi == WIDEST_SET and tx < first for fi, tx in sets)
    narrow = [tx for fi, tx in sets if fi < WIDEST_SET and tx >= first]
    wide_after = len(sets) >= 2 and all(fi == WIDEST_SET for fi, _ in sets[-2:])
    modelled = " ".join(f"{tx}:{int(checker.model.result_of(tx)[0].sets[checker.model.result_of(tx)[1]])}"
                        for tx in sorted({tx for _, tx in checker.mon_aligned}))
    checker.report.add("interpolator set follows the echo",
                       wide_before and bool(narrow) and wide_after,
                       f"SPREAD sets {' '.join(f'{tx}:{fi}' for fi, tx in sets)}; model {modelled}")
    after = [row for row in checker.symbol_rows if row[1] > last + recover]
    if not after:
        return checker.report.add("MER after the echo returns", False, "no monitor symbol after the return")
    rtl = np.mean([row[2] for row in after])
    model = np.mean([row[3] for row in after])
    checker.report.add("MER after the echo returns", abs(rtl - model) <= CELL_MER_DB,
                       f"RTL {rtl:.2f} dB, model {model:.2f} dB over {len(after)} symbols, "
                       f"limit {CELL_MER_DB} dB")


def check_mer_every_symbol(checker, log, lookup):
    worst, seen, bad = 0.0, 0, []
    for row in log if log is not None else []:
        tx = lookup(row[1])
        if tx is None or tx >= checker.model.counted:
            continue
        difference = row[2] / 16.0 - checker.model.mer(tx)
        seen += 1
        worst = max(worst, abs(difference))
        if abs(difference) > MER_REG_DB:
            bad.append(f"count {int(row[1])}: {row[2] / 16.0:.2f} against {checker.model.mer(tx):.2f}")
    checker.report.add("MER register every symbol", seen > 0 and not bad,
                       f"{seen} symbols read, worst difference {worst:.2f} dB, limit {MER_REG_DB} dB"
                       + (f", first miss {bad[0]}" if bad else ""))


def check_tps_frame(checker):
    need = checker.model.run["tps_frame"]
    longest = length = 0
    previous = None
    for count, bit in checker.tps:
        count = int(count)
        if previous is not None and (count - previous[0]) % 256 == 1:
            tx = previous[1] + 1
        else:
            tx = nearest_tx(checker, count, previous)
            length = 0
        if tx is None or tx >= checker.model.counted:
            previous, length = None, 0
            continue
        sent, first = checker.model.tps_sent(tx)
        length = length + 1 if bit == sent and not first else 0
        longest = max(longest, length)
        previous = (count, tx)
    checker.report.add("TPS frame", longest >= need,
                       f"longest run of consecutive raw bits equal to the sent bits {longest}, "
                       f"at least {need}, {len(checker.tps)} read")


def nearest_tx(checker, count8, previous):
    """Transmitted symbol of an 8-bit count: the first one not before the previous entry."""
    floor = previous[1] if previous else 0
    for tx in range(floor, checker.model.counted):
        full = lookup_count(checker, tx)
        if full is not None and full % 256 == count8:
            return tx
    return None


def lookup_count(checker, tx):
    pairs = [(int(occ[0, 0]), t) for occ, t in checker.mon_aligned]
    if not pairs:
        return None
    count, known = min(pairs, key=lambda p: abs(p[1] - tx))
    return (count + tx - known) % 65536


def check_cycles(checker, log):
    limit = checker.model.run["cycles_8k_pct"]
    period = P.symbol_len(1, 0) * P.CYCLES_PER_SAMPLE
    rows = [] if log is None else [row for row in log if (row[5] >> 5) & 1 and (row[5] >> 6) & 3 == 0
                                   and row[3] > 0]
    worst = max((row[3] for row in rows), default=0)
    checker.report.add("cycle use 8K guard 1/32", bool(rows) and worst <= limit / 100.0 * period,
                       f"largest CYCLES {worst} of {period} ({worst / period:.1%}, limit {limit}%) "
                       f"over {len(rows)} 8K symbols")


def check_fec_hold(checker):
    regs = checker.regs
    drops = regs.get("OUTBUF_DROPS", 0)
    status = regs.get("IRQ_STATUS", 0)
    flagged = int(np.sum((checker.hp[:, 1] == 1) & np.r_[True, checker.hp[1:, 0] != checker.hp[:-1, 0]])) \
        if len(checker.hp) else 0
    checker.report.add("output buffer overflow", drops > 0 and bool(status & IRQ_OUTBUF_DROP) and flagged > 0,
                       f"OUTBUF_DROPS {drops}, IRQ_STATUS.OUTBUF_DROP {int(bool(status & IRQ_OUTBUF_DROP))}, "
                       f"{flagged} HP symbols with the drop flag")
    if len(checker.model.segments) == 1:
        return
    # The first new-mode symbols may be refused by their delivery verdicts, so the
    # row judges the first one delivered: it must be whole.
    last = checker.model.segments[-1]
    on_mon = sorted(tx for _, tx in checker.mon_aligned if checker.model.segment_of(tx)[0] is last)
    beats = P.beats_per_symbol(last.mode, last.constel, last.alpha)[0]
    first = None
    for occ in occurrences(checker.hp):
        tx, _ = checker.align_soft(occ, 0)
        if tx is not None and checker.model.segment_of(tx)[0] is last:
            first = (occ, tx)
            break
    if first is None:
        return checker.report.add("first symbol of the new mode", False,
                                  f"{len(on_mon)} new-mode symbols at the equalizer, none delivered")
    occ, tx = first
    whole = len(occ) == beats and occ[-1, 2] == 1 and occ[:-1, 2].sum() == 0
    checker.report.add("first symbol of the new mode", whole,
                       f"first delivered new-mode symbol {tx}: {len(occ)} beats of {beats}; "
                       f"not delivered before it {[t for t in on_mon if t < tx]}")


def check_overflow_mode_change(checker):
    """Output buffer full of old-mode symbols while the first new-mode symbols arrive.

    A symbol that reached the equalizer and was not delivered was either
    dropped at the full buffer (counted) or refused by its delivery verdict
    (not counted), so the new-mode drops are the counted drops less the
    old-mode symbols lost after the first delivered one.
    """
    regs = checker.regs
    drops = regs.get("OUTBUF_DROPS", 0)
    status = regs.get("IRQ_STATUS", 0)
    last = checker.model.segments[-1]
    on_mon = sorted({tx for _, tx in checker.mon_aligned})
    beats = P.beats_per_symbol(last.mode, last.constel, last.alpha)[0]
    delivered, first = set(), None
    for occ in occurrences(checker.hp):
        tx, _ = checker.align_soft(occ, 0)
        if tx is None:
            continue
        delivered.add(tx)
        if first is None and checker.model.segment_of(tx)[0] is last:
            first = (occ, tx)
    new_mode = [tx for tx in on_mon if checker.model.segment_of(tx)[0] is last]
    if first is None or not new_mode or not delivered:
        return checker.report.add("overflow across the mode change", False,
                                  f"{len(new_mode)} new-mode symbols at the equalizer, "
                                  f"{'none' if first is None else 'one'} delivered")
    occ, tx = first
    old_lost = [t for t in on_mon if min(delivered) < t and t not in delivered
                and checker.model.segment_of(t)[0] is not last]
    new_drops = drops - len(old_lost)
    checker.report.add("overflow across the mode change", new_drops >= 1 and bool(status & IRQ_OUTBUF_DROP),
                       f"OUTBUF_DROPS {drops}, old-mode symbols lost {len(old_lost)}, so {new_drops} "
                       f"new-mode drops (at least 1); new-mode symbols before the first delivered one "
                       f"{[t for t in new_mode if t < tx]}; IRQ_STATUS.OUTBUF_DROP {int(bool(status & IRQ_OUTBUF_DROP))}")
    whole = len(occ) == beats and occ[-1, 2] == 1 and occ[:-1, 2].sum() == 0
    flagged = bool(np.all(occ[:, 1] == 1))
    checker.report.add("first new-mode symbol after the drop", whole and flagged,
                       f"transmitted {tx}: {len(occ)} beats of {beats}, drop flag {int(flagged)}")


def occurrences(rows):
    """HP beats split into symbols on tlast or a count change."""
    out, start = [], 0
    for i in range(1, len(rows) + 1):
        if i == len(rows) or rows[i - 1, 2] or rows[i, 0] != rows[i - 1, 0]:
            out.append(rows[start:i])
            start = i
    return out


def check_tps_across_drops(checker):
    """Symbols dropped at the output buffer still give their TPS bits, and so does the one after each."""
    delivered = {checker.align_soft(o, 0)[0] for o in occurrences(checker.hp)} - {None}
    on_mon = sorted({tx for _, tx in checker.mon_aligned})
    dropped = [tx for tx in on_mon if tx not in delivered and delivered
               and min(delivered) < tx < max(delivered)]
    bits = {}
    for count, bit in checker.tps:
        bits.setdefault(int(count), int(bit))
    wanted = sorted(set(dropped) | {tx + 1 for tx in dropped})
    missing, wrong = [], []
    for tx in wanted:
        count = lookup_count(checker, tx)
        if count is None or count % 256 not in bits:
            missing.append(tx)
        elif bits[count % 256] != checker.model.tps_sent(tx)[0]:
            wrong.append(tx)
    checker.report.add("TPS bits across dropped symbols", bool(dropped) and not missing and not wrong,
                       f"{len(dropped)} symbols dropped at the output buffer "
                       f"({' '.join(str(t) for t in dropped) or 'none'}); of their TPS bits and the next "
                       f"symbol's, {len(missing)} missing, {len(wrong)} wrong of {len(wanted)}")


def check_monitor_drops(checker):
    drops = checker.regs.get("MON_DROPS", 0)
    status = checker.regs.get("IRQ_STATUS", 0)
    flagged = int(checker.mon[:, 3].sum()) if len(checker.mon) else 0
    checker.report.add("monitor drop interrupt", drops > 0 and flagged > 0 and bool(status & IRQ_MON_DROP),
                       f"MON_DROPS {drops}, {flagged} gap flags, IRQ_STATUS.MON_DROP "
                       f"{int(bool(status & IRQ_MON_DROP))}")


def true_noise(checker):
    """Noise power of every branch per carrier, in the model's units.

    The channel adds the same noise to each branch and scales only the signal
    by its branch gain, so the branches share one noise power.
    """
    branches = checker.model.receiver.branches
    return np.full(branches, 10 ** (-checker.model.case["channel"]["snr_db"] / 10))


def mrc_cells(checker, tx):
    """Cells and CSI power of symbol tx combined with the true noise of each branch."""
    result, s = checker.model.result_of(tx)
    weight = (1.0 / true_noise(checker))[:, None]
    return rx.combine(result.Y[:, s], result.H[:, s], weight)


def delivered_by_count(checker):
    """Whole HP symbols placed by their symbol count, as (occurrence, tx).

    The count goes through the aligned monitor symbols rather than through the
    soft values, because a symbol whose CSI has collapsed has too many soft
    values at 0 to be aligned by them.
    """
    lookup = count_to_tx(checker)
    out = []
    for occ in occurrences(checker.hp):
        tx = lookup(occ[0, 0])
        whole = occ[-1, 2] == 1 and occ[:-1, 2].sum() == 0
        if tx is not None and tx < checker.model.counted and whole and len(occ) == checker.model.beats(tx)[0]:
            out.append((occ, tx))
    return out


def model_csi_mean(checker, occ, tx):
    """The model's mean CSI over the data cells of one monitor symbol."""
    result, s = checker.model.result_of(tx)
    carriers = occ[:, 1]
    data = result.cmap.data[result.segment.phase(s)][carriers]
    return float(result.csi[s, carriers[data]].mean()) if data.any() else None


def check_csi_neighbours(checker):
    """Mean data-cell CSI of every delivered symbol against that of the monitor symbols on either side.

    In a fading case the block's ratio is divided by the model's ratio over the
    same symbols, because the channel power moves between them.
    """
    limit = checker.model.run["csi_step_pct"] / 100.0
    follow = checker.model.run.get("csi_follow_model", 0)
    tx_of = {id(occ): tx for occ, tx in checker.mon_aligned}
    means = []
    for occ in checker.mon_occs:
        data = occ[:, 2] == 0
        means.append(occ[data, 7].mean() if data.any() else None)

    delivered = {tx for _, tx in delivered_by_count(checker)}
    need = checker.model.run["min_symbols"]
    position = {id(occ): i for i, occ in enumerate(checker.mon_occs)}
    checked, misses, worst = 0, [], (1.0, None)
    for occ, tx in checker.mon_aligned:
        if tx not in delivered or means[position[id(occ)]] is None:
            continue
        at = position[id(occ)]
        around, model_around = [], []
        for step in (-1, 1):
            near = at + step
            if not 0 <= near < len(checker.mon_occs) or means[near] is None:
                continue
            other = checker.mon_occs[near]
            follows = (int(other[0, 0]) - int(occ[0, 0])) % 65536 == step % 65536
            if follows and tx_of.get(id(other), tx + step) == tx + step:
                around.append(means[near])
                if follow:
                    model_around.append(model_csi_mean(checker, other, tx + step))
        mean = means[at]
        if not around:
            misses.append(f"{tx} ({mean:.1f}) has no monitor symbol on either side")
            continue
        checked += 1
        ratio = mean / np.mean(around)
        text = f"{tx}: {mean:.1f} against {' '.join(f'{a:.1f}' for a in around)}"
        if follow:
            model_mean = model_csi_mean(checker, occ, tx)
            expected = model_mean / np.mean(model_around)
            ratio /= expected
            text += f", model {model_mean:.1f} against {' '.join(f'{a:.1f}' for a in model_around)}"
        if abs(ratio - 1) >= abs(worst[0] - 1):
            worst = (ratio, text)
        if abs(ratio - 1) > limit:
            misses.append(text)

    unseen = sorted(delivered - {tx for _, tx in checker.mon_aligned})
    ok = checked >= need and not misses and not unseen
    detail = (f"{checked} delivered symbols (at least {need}), worst {worst[1] or '-'} "
              f"({'ratio against the model' if follow else 'ratio'} {worst[0]:.2f}, "
              f"limit {checker.model.run['csi_step_pct']} %)")
    if misses:
        detail += "; " + "; ".join(misses)
    if unseen:
        detail += f"; delivered without a monitor symbol: {unseen}"
    checker.report.add("CSI against the neighbours", ok, detail)


def predicted_zeros(checker, tx, csi_share):
    """Zero soft values of symbol tx from the model's own cells and CSI, with the CSI scaled by csi_share."""
    result, s = checker.model.result_of(tx)
    seg = result.segment
    data = result.cmap.data_index[seg.phase(s)]
    csi = np.floor(csi_share * result.csi[s, data] + 0.5)
    return int(np.sum(soft_values(result.x[s, data], csi, seg.constel, seg.alpha, checker.soft4) == 0))


def check_zero_soft(checker):
    """Soft values of 0 on every delivered symbol against what the model's cells predict."""
    run = checker.model.run
    share = run["zero_soft_csi_pct"] / 100.0
    ratio = run["zero_soft_ratio_pct"] / 100.0
    if checker.hier_any:
        return checker.report.add("zero soft values", False, "the rule covers non-hierarchical cases only")
    symbols = delivered_by_count(checker)
    misses, total, expected = [], 0, 0
    for occ, tx in symbols:
        zeros = int(np.sum(occ[:, 3:5] == 0))
        predicted = predicted_zeros(checker, tx, share)
        limit = percentile_count(ratio * predicted)
        total += zeros
        expected += predicted
        if zeros > limit:
            misses.append(f"{tx}: {zeros} of {occ[:, 3:5].size} (predicted {predicted}, limit {limit})")
    ok = bool(symbols) and not misses
    detail = (f"{total} zero soft values on {len(symbols)} delivered symbols, {expected} predicted "
              f"with CSI at {run['zero_soft_csi_pct']} %")
    if misses:
        detail += "; " + "; ".join(misses)
    checker.report.add("zero soft values", ok, detail)


def check_mrc_mer(checker):
    """Equalized-cell MER of the delivered symbols against combining with the true noise of each branch."""
    margin = checker.model.run["mrc_margin_cdb"] / 100.0
    delivered = {tx for _, tx in delivered_by_count(checker)}
    rows = []
    for occ, tx in checker.mon_aligned:
        if tx not in delivered:
            continue
        result, s = checker.model.result_of(tx)
        seg = result.segment
        carriers = occ[:, 1]
        data = result.cmap.data[seg.phase(s)][carriers]
        cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
        x, _ = mrc_cells(checker, tx)
        rows.append((tx, mer_db(cells, seg.constel, seg.alpha), mer_db(x[carriers[data]], seg.constel, seg.alpha),
                     float(result.mer[s])))
    if not rows:
        return checker.report.add("MER against maximal-ratio combining", False,
                                  f"no delivered symbol on the monitor ({len(delivered)} delivered)")
    rtl = np.mean([r[1] for r in rows])
    mrc = np.mean([r[2] for r in rows])
    tracked = np.mean([r[3] for r in rows])
    low = min(rows, key=lambda r: r[1] - r[2])
    checker.report.add("MER against maximal-ratio combining", rtl >= mrc - margin,
                       f"RTL {rtl:.2f} dB, true-noise combining {mrc:.2f} dB (model with its tracked noise "
                       f"{tracked:.2f} dB) over {len(rows)} delivered symbols, limit {mrc - margin:.2f} dB; "
                       f"lowest symbol {low[0]} at {low[1]:.2f} against {low[2]:.2f} dB")


def check_resync(checker):
    """The written re-synchronization leads to a second fill whose symbols are delivered."""
    path = checker.path("resync.txt")
    if not os.path.exists(path):
        return checker.report.add("delivered after the re-synchronization", False, "resync.txt missing")
    sample = fileio.read_pairs(path)["sample"]
    seg = checker.model.segments[0]
    at = (sample - checker.model.starts[0]) // (2 * (seg.N + seg.Ng))
    fills = sorted(tx for tx in checker.restarts if tx > at)
    after = sorted(tx for _, tx in delivered_by_count(checker) if tx > at)
    need = checker.model.run["resync_delivered"]
    checker.report.add("delivered after the re-synchronization", bool(fills) and len(after) >= need,
                       f"CTRL.RESYNC at ADC sample {sample} in transmitted symbol {at}, fills starting "
                       f"{fills or 'none'}, {len(after)} delivered after it (at least {need})")


def finish(checker):
    run = checker.model.run
    log = symbol_log(checker)
    lookup = count_to_tx(checker)
    if run.get("window_isi_free", 0):
        check_windows(checker)
    if run.get("after_first_pct", 0):
        check_after_first(checker)
    if run.get("first_fill_refused", 0):
        check_first_fill(checker)
    if run.get("window_energy", 0):
        check_window_energy(checker)
    if checker.model.case["channel"].get("cw", {}).get("branches"):
        check_cw(checker)
    if "fade_first" in run:
        check_fade(checker, log, lookup)
    if run.get("mer_every_symbol", 0):
        check_mer_every_symbol(checker, log, lookup)
    if run.get("tps_frame", 0):
        check_tps_frame(checker)
    if run.get("cycles_8k_pct", 0):
        check_cycles(checker, log)
    if run.get("fec_hold_from", -1) >= 0:
        check_fec_hold(checker)
    if run.get("mon_drops", 0):
        check_monitor_drops(checker)
    if run.get("tps_across_drops", 0):
        check_tps_across_drops(checker)
    if run.get("hold_new_symbols", 0):
        check_overflow_mode_change(checker)
    if run.get("csi_step_pct", 0):
        check_csi_neighbours(checker)
    if run.get("zero_soft_ratio_pct", 0):
        check_zero_soft(checker)
    if run.get("mrc_margin_cdb", 0):
        check_mrc_mer(checker)
    if run.get("resync_after_first", 0):
        check_resync(checker)
