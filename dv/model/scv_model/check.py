"""Checker: python3 -m scv_model.check --dir DIR."""

import argparse
import os
import sys

import numpy as np

from . import check_channel, check_diversity, clean, fileio, tuner
from . import params as P
from .expect import Expected
from .mapping import mer_against, mer_db, nearest_point

# tolerances, also given in README.rst
SOFT_CLOSE_FRACTION = 0.99
SOFT_SIGN_FRACTION = 0.995
BER_RATIO = 1.3
CELL_MARGIN_DB = 10.0
CELL_MER_DB = 0.3
MER_REG_DB = 0.5
CSI_FRACTION = 0.95
ALIGN_SOFT = 0.8
ALIGN_CELL_DB = 6.0
TPS_MIN = 3
REGISTERS = ("MER", "MER_SYMBOL", "DELIVERED", "OUTBUF_DROPS", "OVERRUNS", "CELL_ERRORS", "MON_DROPS")
# a symbol leaves the three-symbol data delay and the deinterleaver about four
# symbols after it ends, and the signal starts up to one symbol after enable
ACQ_LATENCY = 5


class Report:
    def __init__(self):
        self.rows = []
        # rows that decide the result, all of them when None
        self.judged = None

    def add(self, name, ok, detail):
        self.rows.append((name, bool(ok), detail))
        return ok

    def counts(self, name):
        return self.judged is None or name in self.judged or name == "checker"

    def failed(self):
        out = [r for r in self.rows if not r[1] and self.counts(r[0])]
        present = {r[0] for r in self.rows}
        for name in self.judged or ():
            if name not in present:
                out.append((name, False, "row missing"))
        return out

    def print(self, title):
        print(f"check {title}")
        width = max(len(r[0]) for r in self.rows)
        for name, ok, detail in self.rows:
            verdict = ("PASS" if ok else "FAIL") if self.counts(name) else "info"
            print(f"  {name:<{width}}  {verdict}  {detail}")
        for name in self.judged or ():
            if name not in {r[0] for r in self.rows}:
                print(f"  {name:<{width}}  FAIL  row missing")
        bad = len(self.failed())
        total = len([r for r in self.rows if self.counts(r[0])]) + len(
            [n for n in self.judged or () if n not in {r[0] for r in self.rows}])
        print(f"result: {'PASS' if bad == 0 else 'FAIL'} ({total - bad} passed, {bad} failed)")


def occurrences(rows, count_col, last_col):
    """Split beats into symbols: a new symbol starts after tlast or on a count change."""
    if len(rows) == 0:
        return []
    cuts = np.flatnonzero((rows[:-1, last_col] != 0) | (rows[1:, count_col] != rows[:-1, count_col])) + 1
    bounds = [0] + cuts.tolist() + [len(rows)]
    return [rows[start:stop] for start, stop in zip(bounds, bounds[1:])]


def soft_error_bits(values, bits):
    """Hard-decision errors: a zero soft value counts as half an error."""
    return np.sum(np.where(values == 0, 0.5, (values < 0) != (bits == 1)))


def model_count_test(errors_rtl, errors_model, bits):
    """Error count against the model's own count on the same bits."""
    mean = BER_RATIO * errors_model
    limit = clean.percentile_count(mean)
    return (errors_rtl <= limit,
            f"RTL {errors_rtl:g} errors ({errors_rtl / bits:.2e}), model {errors_model:g} ({errors_model / bits:.2e}), "
            f"limit {limit} (99 % of Poisson {mean:.1f}), {int(bits)} bits")


def clean_count_test(case, errors_rtl, bits):
    """A bound of the requirements: twice the clean figure, as a count."""
    key = clean.clean_key(case)
    figure = clean.figure(case)
    if figure is None:
        return False, f"no clean figure for '{key}' (python3 -m scv_model.clean)"
    rate = figure[0] / figure[1]
    mean = clean.BOUND_FACTOR * rate * bits
    limit = clean.percentile_count(mean)
    enough = mean >= clean.MIN_PREDICTED
    detail = (f"RTL {errors_rtl:g} errors in {int(bits)} bits ({errors_rtl / bits:.2e}), clean {rate:.2e}, "
              f"bound predicts {mean:.1f}, limit {limit}")
    if not enough:
        detail += f", too few bits (at least {clean.MIN_PREDICTED} predicted errors needed)"
    return enough and errors_rtl <= limit, detail


class Checker:
    def __init__(self, folder, reference=None):
        self.folder = folder
        # folder of a second run of the same stimulus that a case is judged against
        self.reference = reference
        self.report = Report()
        self.cache = {}
        self.symbol_rows = []
        self.tail_whole = {}

    def print_symbols(self):
        print("  count  sent  MER RTL  MER model  RTL against model  window")
        for count, tx, rtl, model, versus, offset in self.symbol_rows:
            print(f"  {count:5d}  {tx:4d}  {rtl:7.2f}  {model:9.2f}  {versus:17.2f}  {offset:+8.3f}")

    def path(self, name):
        return os.path.join(self.folder, name)

    def load(self):
        self.driven = fileio.read_table(self.path("adc_driven.txt"), 7, allow_empty=False)
        self.model = Expected(self.folder)
        self.rf = fileio.read_rf(self.path("rf.txt"))
        self.hp = fileio.read_table(self.path("hp.txt"), 5)
        self.lp = fileio.read_table(self.path("lp.txt"), 5)
        self.mon = fileio.read_table(self.path("mon.txt"), 8)
        self.tps = fileio.read_table(self.path("tps.txt"), 2)
        self.regs = fileio.read_pairs(self.path("regs.txt"))
        self.parity = self.model.config["parity"]
        self.soft4 = self.model.config["soft4"]
        self.hier_any = any(P.hierarchical(s.constel, s.alpha) for s in self.model.segments)

    def constellation(self, tx):
        seg, _ = self.model.segment_of(tx)
        return seg.constel, seg.alpha

    def odd(self, count):
        return (int(count) & 1) ^ self.parity

    def model_soft(self, tx, odd):
        key = ("soft", tx, odd)
        if key not in self.cache:
            self.cache[key] = self.model.soft(tx, odd)
        return self.cache[key]

    def running_mean(self, txs):
        """Symbols whose CSI uses a running mean: the first one and each one after a restart."""
        skip = ({min(txs)} if txs else set()) | (self.restarts & txs)
        return skip if len(skip) < len(txs) else set()

    # tuner model

    def check_tuner(self):
        samples = self.model.run["samples"]
        if len(self.driven) < samples:
            return self.report.add("tuner", False, f"{len(self.driven)} driven samples, expected {samples}")
        rows = self.driven[:samples]
        adc_i, adc_q = tuner.drive(self.rf[:samples], rows[:, 4:6], rows[:, 6], self.model.zero_if)
        diff_i = np.abs(adc_i - rows[:, [0, 2]])
        diff_q = np.abs(adc_q - rows[:, [1, 3]]) if self.model.zero_if else np.zeros_like(diff_i)
        worst = int(max(diff_i.max(), diff_q.max()))
        clipped = float(np.mean(np.abs(rows[:, [0, 2]]) >= 2047))
        agc = rows[-1, 4:6]
        return self.report.add("tuner", worst <= 1,
                               f"max ADC difference {worst} LSB, clipped {clipped:.2%}, final agc {agc[0]} {agc[1]}")

    # alignment of received symbols to transmitted ones

    def align_soft(self, occ, stream):
        count = occ[0, 0]
        values = occ[:, 3:5].reshape(-1)
        best, best_tx = 0.0, None
        for tx in range(len(self.model.symbols)):
            expect = self.model_soft(tx, self.odd(count))[stream]
            n = min(len(values), len(expect))
            if n == 0:
                continue
            use = (expect[:n] != 0) & (values[:n] != 0)
            if use.sum() == 0:
                continue
            score = np.mean(np.sign(expect[:n][use]) == np.sign(values[:n][use]))
            if score > best:
                best, best_tx = score, tx
        return (best_tx, best) if best >= ALIGN_SOFT else (None, best)

    def align_mon(self, occ):
        carriers = occ[:, 1]
        cells = (occ[:, 5] + 1j * occ[:, 6]) / 512.0
        best, best_tx = -99.0, None
        for tx in range(len(self.model.symbols)):
            result, s = self.model.result_of(tx)
            if carriers.max() >= result.cmap.K:
                continue
            data = result.cmap.data[result.segment.phase(s)][carriers]
            if data.sum() < 16:
                continue
            score = mer_against(cells[data], result.x[s, carriers[data]])
            if score > best:
                best, best_tx = score, tx
        return (best_tx, best) if best >= ALIGN_CELL_DB else (None, best)

    # soft-bit streams

    def check_stream(self, name, rows, stream):
        occs = occurrences(rows, 0, 2)
        whole, broken = [], []
        tail = 0
        limit = 7 if self.soft4 else 3
        if len(rows) and np.abs(rows[:, 3:5]).max() > limit:
            self.report.add(f"{name} range", False, f"soft value beyond +-{limit}")
        for occ in occs:
            tx, _ = self.align_soft(occ, stream)
            ok = tx is not None
            if ok:
                expected = self.model.beats(tx)[stream]
                ok = (len(occ) == expected and occ[-1, 2] == 1 and occ[:-1, 2].sum() == 0
                      and np.all(occ[:, 1] == occ[0, 1]))
            if tx is not None and tx >= self.model.counted:
                # a tail symbol only counts towards DELIVERED
                tail += ok
                continue
            (whole if ok else broken).append((occ, tx))
        self.tail_whole[name] = tail
        cut = 1 if (self.model.run["reset_core_at"] >= 0 or self.model.run["reset_adc_at"] >= 0) else 0
        detail = f"{len(whole)} whole, {len(broken)} not, {tail} tail"
        if broken:
            first = broken[0]
            detail += f" (count {first[0][0, 0]}: {len(first[0])} beats, aligned to {first[1]})"
        self.report.add(f"{name} whole symbols", len(broken) <= cut, detail)

        txs = [tx for _, tx in whole]
        dups = len(txs) - len(set(txs))
        order = all(b > a for a, b in zip(txs, txs[1:]))
        self.report.add(f"{name} order", dups == 0 and order,
                        f"transmitted symbols {txs[0] if txs else '-'}..{txs[-1] if txs else '-'}, duplicates {dups}")
        return whole

    def compare_soft(self, name, whole, stream):
        close = total = agree = strong = 0
        errors_rtl = errors_model = bits = 0.0
        skip = self.running_mean({tx for _, tx in whole})
        for occ, tx in whole:
            odd = self.odd(occ[0, 0])
            values = occ[:, 3:5].reshape(-1)
            expect = self.model_soft(tx, odd)[stream]
            sent = self.model.bits(tx, odd)[stream]
            errors_rtl += soft_error_bits(values, sent)
            errors_model += soft_error_bits(expect, sent)
            bits += len(sent)
            if tx in skip:
                continue
            close += np.sum(np.abs(values - expect) <= 1)
            total += len(values)
            mask = np.abs(expect) >= 2
            agree += np.sum(np.sign(values[mask]) == np.sign(expect[mask]))
            strong += mask.sum()
        if bits == 0:
            return self.report.add(f"{name} soft values", False, "no whole symbol to compare")
        close_fraction = close / total if total else 0.0
        sign_fraction = agree / strong if strong else 0.0
        self.report.add(f"{name} soft values", total > 0 and close_fraction >= SOFT_CLOSE_FRACTION
                        and sign_fraction >= SOFT_SIGN_FRACTION,
                        f"within 1 LSB {close_fraction:.4f}, hard decisions agree {sign_fraction:.4f}")
        self.report.add(f"{name} BER", *model_count_test(errors_rtl, errors_model, bits))
        if clean.impaired(self.model.case):
            self.report.add(f"{name} BER against clean", *clean_count_test(self.model.case, errors_rtl, bits))

    # drop flags and counters

    def check_drops(self, whole):
        # A symbol refused by its delivery verdict leaves a gap without the drop
        # flag, so only a counted drop (output buffer, overrun, cell count) needs
        # one, and every flag needs a gap and a counted drop.
        resets = self.model.run["reset_core_at"] >= 0 or self.model.run["reset_adc_at"] >= 0
        single = len(self.model.segments) == 1 and not resets
        bad = []
        missing = flagged = 0
        for i in range(1, len(whole)):
            (occ_a, tx_a), (occ_b, tx_b) = whole[i - 1], whole[i]
            step = (int(occ_b[0, 0]) - int(occ_a[0, 0])) % 65536
            flag = occ_b[0, 1] == 1
            same_epoch = step == tx_b - tx_a
            if same_epoch and step > 1:
                missing += step - 1
                flagged += flag
            if flag and step == 1:
                bad.append(f"count {occ_b[0, 0]} has the drop flag without a gap")
            if single and not same_epoch:
                bad.append(f"count {occ_b[0, 0]} breaks the count-to-symbol step")
        dropped = sum(self.regs.get(k, 0) for k in ("OUTBUF_DROPS", "OVERRUNS", "CELL_ERRORS"))
        if single and flagged > dropped:
            bad.append(f"{flagged} gaps with the drop flag, drop counters say {dropped}")
        if single and dropped > 0 and missing > 0 and flagged == 0:
            bad.append(f"{dropped} counted drops and {missing} missing symbols, but no drop flag")
        # a clean single path gives the sequencer no reason to refuse a symbol
        chan = self.model.case["channel"]
        clean = (single and len(chan.get("paths", [[0.0, 0.0]])) == 1 and not chan.get("doppler_hz")
                 and not chan.get("fades") and chan.get("level_db", 0.0) <= 20.0
                 and not any(chan.get(key) for key in ("impulse", "cw", "tones", "adjacent", "iq", "lo")))
        if clean and missing > dropped:
            bad.append(f"{missing} symbols missing on a clean channel, drop counters say {dropped}")
        detail = bad[0] if bad else f"{missing} missing symbols, {flagged} gaps flagged, counters {dropped}"
        return self.report.add("drop flags", not bad, detail)

    # monitor stream

    def align_monitor(self):
        """Align monitor symbols and move the model's windows onto the block's."""
        self.mon_occs = occurrences(self.mon, 0, 4)
        self.mon_aligned = []
        found = {}
        guess = None
        for occ in self.mon_occs:
            tx, _ = self.align_mon(occ)
            if tx is None or tx >= self.model.counted:
                continue
            self.mon_aligned.append((occ, tx))
            if tx in found:
                continue
            result, s = self.model.result_of(tx)
            carriers = occ[:, 1]
            data = result.cmap.data[result.segment.phase(s)][carriers]
            cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
            index, _ = self.model.symbols[tx]
            same = guess is not None and guess[0] == index
            offset, _ = self.model.match_window(tx, carriers[data], cells, guess[1] if same else None)
            found[tx] = offset
            guess = (index, offset)
        self.windows = found

        # The first monitor symbol of each run of counts was the first out of
        # the data delay. It may be too poor to align (its interpolator is
        # centred on the window start), so the run goes back over the
        # consecutive counts just before its first aligned symbol.
        restarts, previous = [], None
        position = {id(occ): i for i, occ in enumerate(self.mon_occs)}
        aligned_ids = {id(occ) for occ, _ in self.mon_aligned}
        for occ, tx in self.mon_aligned:
            offset = (int(occ[0, 0]) - tx) % 65536
            if offset != previous:
                first, at = tx, position[id(occ)]
                while first > 0 and at > 0 and id(self.mon_occs[at - 1]) not in aligned_ids and \
                        int(self.mon_occs[at - 1][0, 0]) == (first - 1 + offset) % 65536:
                    first, at = first - 1, at - 1
                restarts.append(first)
                previous = offset
        self.restarts = set(restarts)
        if not found:
            return
        self.model.use_windows(found, restarts)

        # then the windows once more with the pilot history in place
        for occ, tx in self.mon_aligned:
            result, s = self.model.result_of(tx)
            carriers = occ[:, 1]
            data = result.cmap.data[result.segment.phase(s)][carriers]
            cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
            found[tx], _ = self.model.match_window(tx, carriers[data], cells, found[tx])
        self.model.use_windows(found, restarts)

    def check_monitor(self, delivered_tx):
        problems, aligned = [], []
        for occ, tx in self.mon_aligned:
            result, s = self.model.result_of(tx)
            carriers = occ[:, 1]
            kinds = result.kinds(s)[carriers]
            both = result.cmap.cp[carriers] & result.cmap.sp[result.segment.phase(s)][carriers]
            kind_ok = np.all((occ[:, 2] == kinds) | (both & (occ[:, 2] == 2)))
            steps = np.diff(carriers)
            order_ok = np.all(steps >= 1) and np.all((steps == 1) | (occ[1:, 3] == 1))
            start_ok = carriers[0] == 0 or occ[0, 3] == 1
            last_ok = (occ[-1, 4] == 1) == (carriers[-1] == result.cmap.K - 1) and occ[:-1, 4].sum() == 0
            if not (kind_ok and order_ok and start_ok and last_ok):
                problems.append(f"count {occ[0, 0]}: kind {kind_ok} order {order_ok} start {start_ok} "
                                f"last {last_ok}")
            aligned.append((occ, tx))
        # symbols too poor to align still need carriers in order and their flags
        seen = {id(occ) for occ, _ in self.mon_aligned}
        active = {self.model.tables.maps[seg.mode].K for seg in self.model.segments}
        for occ in self.mon_occs:
            if id(occ) in seen:
                continue
            carriers = occ[:, 1]
            steps = np.diff(carriers)
            order_ok = np.all(steps >= 1) and np.all((steps == 1) | (occ[1:, 3] == 1))
            start_ok = carriers[0] == 0 or occ[0, 3] == 1
            last_ok = occ[:-1, 4].sum() == 0 and (occ[-1, 4] == 0 or carriers[-1] + 1 in active)
            if not (order_ok and start_ok and last_ok):
                problems.append(f"count {occ[0, 0]} (not aligned): order {order_ok} start {start_ok} "
                                f"last {last_ok}")
        self.report.add("monitor format", not problems and aligned,
                        problems[0] if problems else f"{len(aligned)} symbols aligned of {len(self.mon_occs)}")

        flagged = int(self.mon[:, 3].sum()) if len(self.mon) else 0
        drops = self.regs.get("MON_DROPS", 0)
        self.report.add("monitor drops", flagged <= drops and (drops == 0 or flagged > 0),
                        f"{flagged} beats with the gap flag, MON_DROPS {drops}")
        return aligned

    def check_cells(self, aligned, delivered_tx):
        use = [a for a in aligned if a[1] in delivered_tx] or aligned
        if not use:
            return self.report.add("equalized cells", False, "no aligned monitor symbol")
        rtl, ref = [], []
        csi_ok = csi_total = 0
        skip = self.running_mean({tx for _, tx in use})
        per_symbol = []
        # signal and error power over every cell of the block and of the model
        pooled = np.zeros((2, 2))
        for occ, tx in use:
            result, s = self.model.result_of(tx)
            carriers = occ[:, 1]
            data = result.cmap.data[result.segment.phase(s)][carriers]
            cells = (occ[data, 5] + 1j * occ[data, 6]) / 512.0
            model = result.x[s, carriers[data]]
            seg = result.segment
            mer_rtl = mer_db(cells, seg.constel, seg.alpha)
            mer_model = mer_db(model, seg.constel, seg.alpha)
            per_symbol.append((mer_rtl, mer_model, mer_against(cells, model)))
            for row, values in enumerate((cells, model)):
                ideal = nearest_point(values, seg.constel, seg.alpha)
                pooled[row] += (np.sum(np.abs(ideal) ** 2), np.sum(np.abs(values - ideal) ** 2))
            self.symbol_rows.append((int(occ[0, 0]), tx, mer_rtl, mer_model, per_symbol[-1][2],
                                     self.windows.get(tx, 0.0)))
            if tx not in skip:
                csi_model = result.csi[s, carriers[data]]
                csi_rtl = occ[data, 7]
                csi_ok += np.sum(np.abs(csi_rtl - csi_model) <= np.maximum(8, 0.15 * csi_model))
                csi_total += data.sum()
            rtl.append(cells)
            ref.append(model)
        rtl_mer = np.mean([p[0] for p in per_symbol])
        model_mer = np.mean([p[1] for p in per_symbol])
        versus = mer_against(np.concatenate(rtl), np.concatenate(ref))
        ok = versus >= model_mer + CELL_MARGIN_DB and abs(rtl_mer - model_mer) <= CELL_MER_DB
        pooled_db = 10 * np.log10(pooled[:, 0] / np.maximum(pooled[:, 1], 1e-30))
        # Use case 1 judges the MER of all delivered cells together as well,
        # because a mean of per-symbol figures in dB hides a few poor symbols.
        # Every delivered symbol must then be among them.
        unplaced = sorted(delivered_tx - {tx for _, tx in use})
        if self.model.run.get("after_first_pct", 0):
            ok = ok and abs(pooled_db[0] - pooled_db[1]) <= CELL_MER_DB and not unplaced
        offsets = [self.windows[tx] for _, tx in use if tx in self.windows]
        where = f", window {min(offsets):+.3f}..{max(offsets):+.3f}" if offsets else ""
        centres = [self.model.result_of(tx)[0].centres[self.model.result_of(tx)[1]] for _, tx in use]
        sets = sorted({int(self.model.result_of(tx)[0].sets[self.model.result_of(tx)[1]]) for _, tx in use})
        where += (f", model interpolator centre {min(centres):+.0f}..{max(centres):+.0f}, "
                  f"set {' '.join(str(v) for v in sets)}")
        self.report.add("equalized cells", ok,
                        f"MER RTL {rtl_mer:.2f} dB, model {model_mer:.2f} dB, RTL against model "
                        f"{versus:.2f} dB over {len(use)} symbols, all cells together RTL {pooled_db[0]:.2f} dB, "
                  f"model {pooled_db[1]:.2f} dB{where}"
                  + (f", delivered without an aligned monitor symbol: {unplaced}" if unplaced else ""))
        fraction = csi_ok / csi_total if csi_total else 0.0
        self.report.add("CSI", csi_total > 0 and fraction >= CSI_FRACTION,
                        f"{fraction:.4f} of data cells within max(8, 15%) of the model")

    # registers

    def epoch_offsets(self, pairs):
        offsets = []
        for count, tx in pairs:
            offset = (int(count) - tx) % 65536
            if not offsets or offsets[-1] != offset:
                offsets.append(offset)
        return offsets

    def check_registers(self, pairs, whole_count):
        regs = self.regs
        offsets = self.epoch_offsets(pairs)
        needed = list(REGISTERS)
        needed += ["ACQ"] if self.model.run.get("acq_limit", 0) else []
        needed += ["CYCLES", "CYCLES_MAX"] if self.model.run.get("cycles_limit_pct", 0) else []
        absent = [name for name in needed if name not in regs]
        self.report.add("registers read", not absent, "missing " + " ".join(absent) if absent else
                        f"{len(regs)} read")
        if "MER" not in regs or "MER_SYMBOL" not in regs:
            self.report.add("MER register", False, "MER or MER_SYMBOL not read")
        else:
            count = regs["MER_SYMBOL"] & 0xFFFF
            tx = None
            if offsets:
                tx = (count - offsets[-1]) % 65536
            if tx is None or tx >= len(self.model.symbols):
                self.report.add("MER register", False, f"MER_SYMBOL {count} matches no transmitted symbol")
            else:
                model = self.model.mer(tx)
                value = regs["MER"] / 16.0
                self.report.add("MER register", abs(value - model) <= MER_REG_DB,
                                f"{value:.2f} dB for count {count}, model {model:.2f} dB")
        resets = self.model.run["reset_core_at"] >= 0
        delivered = regs.get("DELIVERED")
        if delivered is None:
            self.report.add("DELIVERED", False, "not read")
        else:
            seen = whole_count + self.tail_whole.get("HP", 0)
            ok = (1 <= delivered <= seen) if resets else delivered == seen
            self.report.add("DELIVERED", ok, f"register {delivered}, whole symbols seen {seen}")
        limit = self.model.run.get("acq_limit", 0)
        if limit:
            symbols = regs.get("ACQ", 0) & 0xFF
            first = self.first_tx
            ok = 1 <= symbols <= limit and first is not None and first <= limit - ACQ_LATENCY
            self.report.add("acquisition", ok, f"ACQ {symbols} symbols (limit {limit}), first delivered "
                                               f"symbol {first} (limit {limit - ACQ_LATENCY})")
        limit = self.model.run.get("cycles_limit_pct", 0)
        if limit:
            period = self.model.period_cycles()
            worst = regs.get("CYCLES_MAX", 0)
            ok = 0 < worst <= limit / 100.0 * period
            self.report.add("cycle use", ok, f"CYCLES_MAX {worst} of {period} ({worst / period:.1%}, "
                                             f"limit {limit}%), CYCLES {regs.get('CYCLES', 0)}")

    def check_tps(self, pairs):
        offsets = self.epoch_offsets(pairs)
        if not offsets:
            return self.report.add("TPS bits", False, f"no aligned symbol to place the {len(self.tps)} TPS counts")
        valid = self.tps
        checked = wrong = 0
        previous_count, previous_tx = None, -1
        seen = {}
        for count, tx in pairs:
            seen.setdefault((int(count) - tx) % 65536, []).append(int(count) % 256)
        epoch = 0
        for count, bit in valid:
            # A count that follows the previous one stays in its epoch. After a
            # gap or a restart of the counts the entry may move to a later epoch,
            # the one whose aligned counts lie nearest, ties going to the earliest
            # symbol. The symbol is never before the previous entry's.
            consecutive = previous_count is not None and (int(count) - previous_count) % 256 == 1
            previous_count = int(count)
            tx, best = None, None
            for tries in ([epoch], range(epoch, len(offsets))) if consecutive else (range(epoch, len(offsets)),):
                for e in tries:
                    o = offsets[e]
                    near = min(min((int(count) - c) % 256, (c - int(count)) % 256) for c in seen[o])
                    for base in range(0, len(self.model.symbols) + 256, 256):
                        t = base + ((int(count) - o) % 256)
                        if t < len(self.model.symbols) and t >= previous_tx and (best is None or (near, t) < best[:2]):
                            tx, best = t, (near, t, e)
                if tx is not None:
                    break
            if tx is None:
                continue
            previous_tx, epoch = tx, best[2]
            if tx >= self.model.counted:
                continue
            sent, first = self.model.tps_sent(tx)
            if first or not consecutive:
                continue
            checked += 1
            if bit != sent and self.model.tps_model(tx) == sent:
                wrong += 1
        self.report.add("TPS bits", checked >= TPS_MIN and wrong == 0,
                        f"{checked} checked, {wrong} wrong, {len(valid)} read")

    def run(self):
        try:
            self.load()
        except fileio.FileError as err:
            self.report.add("files", False, str(err))
            return self.report
        self.report.add("files", True, f"{len(self.hp)} HP, {len(self.lp)} LP, {len(self.mon)} monitor beats")
        if self.model.case.get("judge") and self.report.judged is None:
            self.report.judged = tuple(self.model.case["judge"])
        self.check_tuner()
        self.model.receive(self.driven)
        self.align_monitor()

        whole = self.check_stream("HP", self.hp, 0)
        self.compare_soft("HP", whole, 0)
        if self.hier_any:
            whole_lp = self.check_stream("LP", self.lp, 1)
            self.compare_soft("LP", whole_lp, 1)
            hier = {tx for _, tx in whole if P.hierarchical(*self.constellation(tx))}
            on_lp = {tx for _, tx in whole_lp}
            self.report.add("HP and LP", hier == on_lp,
                            f"{len(hier)} hierarchical symbols on HP, {len(on_lp)} on LP, "
                            f"{len(hier ^ on_lp)} on one port only")
        else:
            self.report.add("LP idle", len(self.lp) == 0, f"{len(self.lp)} beats")
        self.check_drops(whole)
        delivered_tx = {tx for _, tx in whole}
        self.delivered_tx = delivered_tx
        self.first_tx = min(delivered_tx) if delivered_tx else None
        aligned = self.check_monitor(delivered_tx)
        self.check_cells(aligned, delivered_tx)

        pairs = [(occ[0, 0], tx) for occ, tx in whole] + [(occ[0, 0], tx) for occ, tx in aligned]
        pairs.sort(key=lambda p: p[1])
        self.check_registers(pairs, len(whole))
        self.check_tps(pairs)
        check_channel.finish(self)
        check_diversity.finish(self)
        minimum = self.model.run["min_symbols"]
        self.report.add("symbols delivered", len(whole) >= minimum, f"{len(whole)}, at least {minimum}")
        return self.report


def main(argv=None):
    parser = argparse.ArgumentParser(prog="scv_model.check")
    parser.add_argument("--dir", required=True)
    parser.add_argument("--symbols", action="store_true", help="also print a line per monitor symbol")
    parser.add_argument("--rows", help="comma-separated rows that decide the result")
    parser.add_argument("--reference", help="folder of the reference run of a pair case")
    args = parser.parse_args(argv)
    checker = Checker(args.dir, args.reference)
    if args.rows:
        checker.report.judged = tuple(r.strip() for r in args.rows.split(","))
    try:
        report = checker.run()
    except Exception as err:  # a checker that cannot finish fails the test
        report = checker.report
        report.add("checker", False, f"{type(err).__name__}: {err}")
    report.print(args.dir)
    if args.symbols:
        checker.print_symbols()
    return 0 if not report.failed() else 1


if __name__ == "__main__":
    sys.exit(main())
