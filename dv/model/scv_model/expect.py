"""Model results for a case folder, computed on the samples the testbench drove."""

import os

import numpy as np

from . import dsp, fileio, rx, tuner
from . import params as P
from .mapping import mer_against
from .gen import build_segments, counted_symbols
from .tables import Tables

AGC_BLOCK = 256
SETTLED_DB = 6
LEVEL_TARGET = 3268


class Expected:
    """Every transmitted symbol in order, with the model's view of it."""

    def __init__(self, folder, driven=None):
        self.case, self.seed, self.starts, self.genie, self.tx = fileio.load_model(
            os.path.join(folder, "model.npz"))
        self.config = fileio.read_pairs(os.path.join(folder, "config.txt"))
        self.run = fileio.read_pairs(os.path.join(folder, "run.txt"))
        self.tables = Tables(self.case["table_seed"], self.case.get("continual_2k", "drawn"))
        self.segments = build_segments(self.case)
        self.zero_if = bool(self.config["input_zif"])
        self.symbols = []
        for index, seg in enumerate(self.segments):
            self.symbols += [(index, s) for s in range(seg.symbols)]
        # transmitted symbols from this index on are tail and are never judged
        self.counted = counted_symbols(self.case)
        self.results = None
        if driven is not None:
            self.receive(driven)

    def receive(self, driven):
        """driven: (samples, 7) rows of i0 q0 i1 q1 agc0 agc1 afc."""
        samples = self.run["samples"]
        rows = driven[:samples]
        # the front's DC loop starts with the receiver's enable, again after a core reset
        restarts = [0] + [self.run["reset_core_at"]] * (self.run.get("reset_core_at", -1) >= 0)
        trim = self.config.get("dc_trim", 0)

        def removal(hold):
            # the DC loop of each branch holds on that branch's samples over the blanker threshold
            columns = [dsp.dc_removal(rows[:, [column]], restarts, None if hold is None else hold[:, column // 2],
                                      trim) for column in range(4)]
            return np.hstack([columns[0], columns[2]]), np.hstack([columns[1], columns[3]])

        adc_i, adc_q = removal(None)
        blanked = None
        if self.config.get("blank_enable", 0):
            # the loop's hold and the blanker depend on each other, so the mask
            # is taken on the samples without the hold and then once more
            over, blanked = self.blank(adc_i, adc_q)
            adc_i, adc_q = removal(over)
            over, blanked = self.blank(adc_i, adc_q)
        pre = self.undo_tuner(adc_i, adc_q, rows)
        fi_set = None if self.config.get("fi_auto", 0) else self.config.get("fi_set", 3)
        self.receiver = rx.Receiver(pre, self.genie, self.segments, self.starts, self.tables,
                                    [t["cells"] for t in self.tx], fi_set=fi_set,
                                    notch_cw=self.notched_branches(),
                                    fades=self.case["channel"].get("fades", ()),
                                    noise_shift=self.config.get("noise_shift", 3),
                                    thresholds=[self.config.get(f"spread_thr{i}", 0) for i in range(3)],
                                    level=(tuner.gain_linear(self.reference), self.level_starts,
                                           self.config.get("level_target", LEVEL_TARGET)),
                                    steps=self.steps, blanked=blanked)
        self.offsets = [np.zeros(seg.symbols) for seg in self.segments]
        self.results = self.receiver.run(self.offsets)

    def notched_branches(self):
        """Branches whose notch locks on the case's CW carrier."""
        cw = self.case["channel"].get("cw")
        if not cw or not self.config.get("notch_enable", 1):
            return ()
        return tuple(cw.get("branches", range(2)))

    def undo_tuner(self, adc_i, adc_q, rows):
        """Pre-tuner estimate that keeps the steps of agc_word, as the block sees them."""
        # Divide out one gain per branch only, at the median word of the run.
        # The receiver follows the AGC steps with r2c's level normalization,
        # which starts on the first settled block.
        words = rows[:, 4:6].astype(float)
        self.reference = reference = np.median(words, axis=0)

        # The AGC's first settling is divided out sample by sample. The block
        # acquires only after it, but the model's noise states start at the
        # first symbol and would carry the settling for several symbols.
        settled = np.repeat(self.agc_settled(rows, reference), AGC_BLOCK, axis=0)[:len(rows)]
        self.level_starts = np.argmax(settled, axis=0)
        divided = np.where(settled, reference, words)
        self.steps = tuner.gain_linear(words) / tuner.gain_linear(divided)
        return tuner.undo(adc_i, adc_q, divided, rows[:, 6], self.zero_if)

    def agc_settled(self, rows, reference):
        """Per AGC block and branch, whether the AGC has reached its level yet.

        It has from the first block whose power lies within a quarter of the
        target while the word is within SETTLED_DB of the run's median.
        """
        blocks = len(rows) // AGC_BLOCK + 1
        padded = np.zeros((blocks * AGC_BLOCK, 4))
        padded[:len(rows)] = rows[:, :4]
        power = (padded ** 2).reshape(blocks, AGC_BLOCK, 2, 2).sum(axis=3).mean(axis=1)
        words = np.append(rows[::AGC_BLOCK, 4:6], rows[-1:, 4:6], axis=0)[:blocks]
        target = (8.0 * self.config["agc_target"]) ** 2
        level = np.abs(power - target) <= target / 4
        near = level & (np.abs(words - reference) <= SETTLED_DB * tuner.GAIN_STEPS_PER_DB)
        return np.maximum.accumulate(near, axis=0)

    def blank(self, adc_i, adc_q):
        """Over and blanked ADC samples of each branch by the front's rule and CFG_FRONT fields."""
        magnitude = np.abs(adc_i) + (np.abs(adc_q) if self.zero_if else 0.0)
        factor = self.config.get("blank_factor", 8)
        pre, post = self.config.get("blank_pre"), self.config.get("blank_post")
        masks = [dsp.blanker(magnitude[:, b], factor, pre, 0 if post is None else post)
                 for b in range(magnitude.shape[1])]
        return np.stack([m[0] for m in masks], axis=1), np.stack([m[1] for m in masks], axis=1)

    def match_window(self, tx, carriers, cells, guess=None):
        """Window offset of symbol tx at which the model's cells come closest to cells."""
        index, s = self.symbols[tx]
        seg = self.segments[index]
        result = self.results[index]

        # The search scores several hundred windows against one channel
        # estimate, so the estimate's half of rx.combine is taken once here.
        # Every step keeps the operands and order of rx.combine, because the
        # chosen window must match it to the last bit.
        weight = result.weights[s]
        turn = np.exp(-1j * result.phase[:, s])[:, None]
        conj_h = np.conj(result.H[:, s])
        power = np.abs(result.H[:, s])
        power **= 2
        power *= weight
        floor = np.maximum(np.sum(power, axis=0), 1e-30)
        scores = {}

        def score(offset):
            key = float(offset)
            if key not in scores:
                product = conj_h.copy()
                product *= self.receiver.spectrum(index, s, offset)
                product *= turn
                product *= weight
                x = np.sum(product, axis=0)
                x /= floor
                scores[key] = mer_against(cells, x[carriers])
            return scores[key]

        # A window step can move the window by up to a guard between two
        # symbols, so the coarse grid is always scored, and a guess only adds
        # its own point to it.
        reach = int(self.run.get("window_reach", seg.Ng))
        coarse = np.arange(-reach, reach + 1, 8)
        if guess is not None:
            coarse = np.append(coarse, np.round(guess))
        best = max(coarse, key=score)
        best = max(np.arange(best - 8, best + 9), key=score)
        best = max(best + np.arange(-4, 5) / 8.0, key=score)
        return float(best), score(best)

    def use_windows(self, found, restarts=()):
        """Rerun the model with the block's window offsets and pilot-store restarts.

        found maps transmitted symbols to offsets, and symbols without one take
        the nearest. restarts lists the transmitted symbols that were the first
        out of the data delay after an acquisition.
        """
        for index, seg in enumerate(self.segments):
            known = {s: found[tx] for tx, (i, s) in enumerate(self.symbols) if i == index and tx in found}
            if not known:
                continue
            keys = np.array(sorted(known))
            for s in range(seg.symbols):
                self.offsets[index][s] = known[keys[np.argmin(np.abs(keys - s))]]
        self.results = self.receiver.run(self.offsets, self.restart_lists(restarts))

    def restart_lists(self, restarts):
        starts = [[] if seg.continues else [0] for seg in self.segments]
        for tx in restarts:
            index, s = self.symbols[tx]
            starts[index].append(s)
        return starts

    def segment_of(self, tx):
        index, s = self.symbols[tx]
        return self.segments[index], s

    def result_of(self, tx):
        index, s = self.symbols[tx]
        return self.results[index], s

    def beats(self, tx):
        seg, _ = self.segment_of(tx)
        return P.beats_per_symbol(seg.mode, seg.constel, seg.alpha)

    def soft(self, tx, odd):
        result, s = self.result_of(tx)
        return result.soft_streams(s, odd, self.config["soft4"])

    def bits(self, tx, odd):
        index, s = self.symbols[tx]
        return self.results[index].bit_streams(s, odd, self.tx[index]["addr_bits"][s])

    def tps_sent(self, tx):
        index, s = self.symbols[tx]
        return int(self.tx[index]["tps_bits"][s]), s == 0 and not self.segments[index].continues

    def tps_model(self, tx):
        result, s = self.result_of(tx)
        return int(result.tps[s])

    def mer(self, tx):
        result, s = self.result_of(tx)
        return float(result.mer[s])

    def period_cycles(self):
        seg = self.segments[0]
        return P.symbol_len(seg.mode, seg.guard) * P.CYCLES_PER_SAMPLE
