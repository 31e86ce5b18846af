"""Floating-point receiver with genie timing and frequency."""

import numpy as np
from scipy.signal import lfilter

from . import dsp
from .channel import envelope
from .fi_tables import COEFF_FRAC, FI_COEFF, FI_TAPS
from . import params as P
from .interleave import deinterleave, split_streams
from .mapping import mer_db, nearest_point, soft_values

LPF_PASS_HZ = 3.85e6
LPF_STOP_HZ = 4.15e6
BLANK_MARGIN = 2

# The block's noise levels start at one cell LSB squared (2^-9 units)
LEVEL_FLOOR = 2.0 ** -18

# Noise states count in 1/128 of a log2 unit. A state weighs down from 512
# (12 dB) above the lower branch level, and branch levels within 32 (0.75 dB)
# of the lower one weigh alike.
STATE_UNIT = 128
STATE_FLOOR = 512
BRANCH_DEAD_ZONE = 32
EXCESS_MAX = 4095
# Dead zone of a branch's rise over the other, for states of a single measurement
RISE_DEAD_ZONE = 512
# Each carrier counts the measurements its states hold up to this, where the
# dead zone reaches its settled value
COUNT_MAX = 31
# The rise without its floor at 0 is followed from this many measurements on,
# and only while the branch offsets lie less than UNFLOORED_SPAN apart
UNFLOORED_COUNT = 4
UNFLOORED_SPAN = 256
# The deciding branch is never one whose level offset exceeds
# DECIDE_OFFSET_MAX while the other has a channel
DECIDE_OFFSET_MAX = 512
# A fresh symbol keeps the offsets held from the symbol before for this many measured cells
HELD_OFFSET_CELLS = 32
# A cell of a fresh symbol sees the means of branch 0 and 1 over the cells
# accepted at least this many cycles before it, one cell every CELL_CYCLES
MEAN_LAG_CYCLES = (17, 18)
CELL_CYCLES = 4
# The branch means restart with every symbol and step by at most this shift
MEAN_SHIFT = 13
# symbols on either side of a segment boundary whose pilots the temporal interpolation can reach
PILOT_REACH = 4

# averaged power-delay profile: weight of each new response, the share of the
# strongest bin at which a bin counts as a path, and the level over the noise
# mean that the ends of the chosen interval must reach
PROFILE_SHARE = 1.0 / 2.0
PATH_SHARE = 1.0 / 32.0
PATH_OVER_MEAN = 16.0
# a second gap shorter than this share of the largest gives no second placement
SECOND_GAP_SHARE = 1.0 / 4.0
# spread thresholds count samples of the 8K mode
THRESHOLD_N = 8192

# The window search scores the same offsets on every symbol, so their phase
# ramps are kept, up to about 110 MB in the 8K mode
TURNS_KEPT = 1024


def impulse_power(grid, N):
    """Power of the impulse response of (S, G) grid estimates in N/2 bins of 2/3 sample (one grid period)."""
    S, G = grid.shape
    return np.abs(np.fft.ifft(grid, n=N // 2, axis=1)) ** 2


def place_paths(profile, N, hint, kept=None):
    """First and last path of an averaged profile, in samples, read near hint.

    The profile repeats every N/3 samples. The bins after each of the two
    largest gaps between counted bins start a candidate interval (the second
    only when its gap holds a bin and is at least a quarter of the largest),
    and the candidate whose power-weighted centre of counted bins lies nearer
    hint modulo N/3 is taken and unwrapped around hint. A candidate that
    starts at kept (the first path of the last placement) stays unless the
    other's weighted centre lies nearer hint by more than N/12. The ends of
    the interval are its outermost counted bins that also reach
    PATH_OVER_MEAN times the noise mean. Returns None for a profile without a
    path.
    """
    bins = len(profile)
    period = N / 3.0
    strongest = profile.max()
    if strongest <= 0:
        return None
    counted = np.nonzero(profile >= strongest * PATH_SHARE)[0]
    below = profile[profile < strongest * PATH_SHARE]
    # the block divides by the power of two at or below the count
    noise = below.sum() / 2.0 ** np.floor(np.log2(len(below))) if len(below) else 0.0
    gaps = np.diff(np.append(counted, counted[0] + bins)) - 1
    order = np.argsort(gaps, kind="stable")[::-1]
    candidates = [order[0]]
    if len(order) > 1 and gaps[order[1]] > 0 and gaps[order[1]] >= SECOND_GAP_SHARE * gaps[order[0]]:
        candidates.append(order[1])
    placements = []
    for gap in candidates:
        members = np.roll(counted, -((gap + 1) % len(counted)))
        unwrapped = np.where(members >= members[0], members, members + bins)
        strong = unwrapped[profile[members] >= PATH_OVER_MEAN * noise]
        ends = strong if len(strong) else unwrapped[[np.argmax(profile[members])]]
        first, last = ends[0] * period / bins, ends[-1] * period / bins
        weights = profile[members]
        centre = np.sum(weights * unwrapped) / np.sum(weights) * period / bins
        move = period * np.round((hint - centre) / period)
        start = members[0] * period / bins
        placements.append((abs(centre + move - hint), first + move, last + move, start))
    best = min(placements)
    if kept is not None:
        for placement in placements:
            distance = abs((placement[3] - kept + period / 2) % period - period / 2)
            if distance <= N / 192.0 and placement[0] - best[0] <= N / 12.0:
                best = placement
    return best[1], best[2], best[3]


def profile_placement(grids, N, restarts, hints, starts):
    """Interpolator centre and delay spread of every symbol from the averaged profile.

    The branches take turns, one response per symbol, and the average starts
    again with the response of each restart symbol. Symbol s takes the
    placement of the responses up to s - 1. A restart symbol has none and is
    centred on its own window start (starts[s]), and its spread is NaN.
    """
    power = [impulse_power(grid, N) for grid in grids]
    S = power[0].shape[0]
    centres, spreads = np.empty(S), np.zeros(S)
    average, placed, kept, turn = None, None, None, 0
    for s in range(S):
        if s in restarts:
            average, placed, kept, turn = None, None, None, 0
        elif average is None:
            # a segment that continues the one before it: its profile stands in for the earlier one
            found = place_paths(power[0][s], N, hints[s])
            placed = None if found is None else ((found[0] + found[1]) / 2.0, found[1] - found[0])
            kept = None if found is None else found[2]
        centres[s], spreads[s] = (starts[s], np.nan) if placed is None else placed
        response = power[turn % len(power)][s]
        turn += 1
        average = response if average is None else average + (response - average) * PROFILE_SHARE
        found = place_paths(average, N, hints[s], kept)
        if found is not None:
            placed = ((found[0] + found[1]) / 2.0, found[1] - found[0])
            kept = found[2]
    return centres, spreads


def frequency_interpolate(grid, K, N, centre, fi_set):
    """grid: (S, G) estimates on carriers 0, 3, ... K-1, centre per symbol or one for all. Returns (S, K).

    The block's 16-tap FIR with the taps of fi_tables in floating point: the
    grid is turned so that the centre sits at delay zero, carrier k takes the
    window of 16 grid carriers from w = min(max(k // 3 - 7, 0), G - 16) with
    row k - 3w of the set, and the estimate is turned back at its own carrier.
    """
    S, G = grid.shape
    centre = np.broadcast_to(np.asarray(centre, dtype=float), (S,))
    g = np.arange(G)
    k = np.arange(K)
    turned = grid * np.exp(2j * np.pi * 3 * g[None, :] * centre[:, None] / N)
    taps = np.asarray(FI_COEFF[fi_set], dtype=float) / 2.0 ** COEFF_FRAC
    start = np.clip(k // 3 - (FI_TAPS // 2 - 1), 0, G - FI_TAPS)
    rows = k - 3 * start
    out = np.zeros((S, K), dtype=complex)
    for i in range(FI_TAPS):
        out += taps[rows, i][None, :] * turned[:, start + i]
    return out * np.exp(-2j * np.pi * k[None, :] * centre[:, None] / N)


def common_phase(Y, continual, restarts=(0,)):
    """Accumulated CPE of every branch and symbol of Y (branches, symbols, carriers), in radians.

    Postsync turns each branch of a symbol back by the common phase of that
    branch's continual pilots against those of the symbol before, accumulated
    since the pilot history began. A restart begins the sum again at zero.
    """
    B, S = Y.shape[:2]
    pilots = Y[:, :, continual]
    phase = np.zeros((B, S))
    for s in range(1, S):
        if s not in restarts:
            phase[:, s] = phase[:, s - 1] + np.angle(np.sum(pilots[:, s] * np.conj(pilots[:, s - 1]), axis=1))
    return phase


def notch(x, freq_hz, gain=None):
    """Remove a steady carrier at freq_hz, as a notch that has long since locked would.

    The carrier has one amplitude before the tuner, so in samples that keep
    the AGC steps it follows gain, the tuner gain of each sample relative to
    the one divided out. One complex amplitude is fitted to the whole run.
    """
    n = np.arange(len(x))
    gain = np.ones(len(x)) if gain is None else np.asarray(gain, dtype=float)
    shift = np.exp(-2j * np.pi * freq_hz / P.ADC_RATE * n)
    tone = np.sum(x * shift * gain) / np.sum(gain ** 2)
    return x - tone * gain * np.conj(shift)


def temporal_interpolate(pilots, cmap, sp_start, restarts=(0,)):
    """pilots: (S, K) raw pilot estimates. Returns (S, G) on the every-third grid.

    The pilot history begins again at each symbol in restarts, as it does in
    the block after every acquisition, so a symbol never uses a pilot from
    before the restart that precedes it.
    """
    S = pilots.shape[0]
    grid_k = np.arange(0, cmap.K, 3)
    out = np.zeros((S, len(grid_k)), dtype=complex)
    classes = (grid_k % 12) // 3
    for pk in range(4):
        cols = grid_k[classes == pk]
        index = np.nonzero(classes == pk)[0]
        first = (pk - sp_start) % 4
        for s in range(S):
            restart = max([r for r in restarts if r <= s], default=0)
            before = s - ((s - first) % 4)
            after = before if before == s else before + 4
            have_before = before >= restart
            have_after = after < S
            if have_before and have_after:
                t = 0.0 if after == before else (s - before) / 4.0
                value = (1 - t) * pilots[before, cols] + t * pilots[after, cols]
            elif have_before:
                value = pilots[before, cols]
            elif have_after:
                value = pilots[after, cols]
            else:
                value = 0.0
            out[s, index] = value
    return out


class SegmentResult:
    """Expected cells, CSI, soft values, MER and TPS of one segment."""

    def __init__(self, segment, cmap, bitperm):
        self.segment = segment
        self.cmap = cmap
        self.bitperm = bitperm

    def kinds(self, s):
        return self.cmap.kind(self.segment.phase(s))

    def soft_streams(self, s, odd, soft4):
        seg = self.segment
        index = self.cmap.data_index[seg.phase(s)]
        soft = soft_values(self.x[s, index], self.csi[s, index], seg.constel, seg.alpha, soft4)
        cells = deinterleave(soft, self.cmap.symperm, self.bitperm, odd)
        return split_streams(cells, P.hierarchical(seg.constel, seg.alpha))

    def bit_streams(self, s, odd, addr_bits):
        seg = self.segment
        cells = deinterleave(addr_bits, self.cmap.symperm, self.bitperm, odd)
        return split_streams(cells, P.hierarchical(seg.constel, seg.alpha))


class Receiver:
    """Genie-timed receiver over the pre-tuner estimate of every branch.

    Window offsets move a symbol's FFT window by a number of samples against
    the centred window. The spectrum is turned back by the matching phase
    ramp, so only the noise and interference inside the window change. The
    checker uses this to place the model's windows where the block put its.
    """

    def __init__(self, pre, genie, segments, starts, tables, tx_cells, fi_set=3, genie_channel=False,
                 notch_cw=True, fades=(), noise_shift=3, thresholds=(0, 0, 0), level=None, steps=None,
                 blanked=None):
        samples, self.branches = pre.shape
        n = np.arange(samples)
        y = pre / genie["scale"]
        cw_hz = genie.get("cw_hz", np.nan)
        notched = tuple(range(self.branches)) if notch_cw is True else tuple(notch_cw or ())
        for b in notched if np.isfinite(cw_hz) else ():
            y[:, b] = notch(y[:, b], cw_hz, None if steps is None else steps[:, b])
        y = y * np.exp(-2j * np.pi * genie["freq_offset_hz"] / P.ADC_RATE * n)[:, None]
        if blanked is None:
            blanked = np.zeros(samples, dtype=bool)
            for at in genie["impulses"]:
                blanked[max(at - BLANK_MARGIN, 0):at + genie["impulse_length"] + BLANK_MARGIN] = True
            blanked = np.repeat(blanked[:, None], self.branches, axis=1)
        y[blanked] = 0
        self.blanked = blanked.any(axis=1)
        for b in range(self.branches):
            y[:, b] = dsp.fft_mask(y[:, b], P.ADC_RATE, LPF_PASS_HZ, LPF_STOP_HZ)

        # r2c's level normalization, on the filtered samples in ADC LSB
        if level is not None:
            to_adc, level_starts, target = level
            gain = dsp.level_gain(y * (genie["scale"] * np.asarray(to_adc, dtype=float))[None, :], target,
                                  level_starts, blanked)
            y *= gain / gain[0][None, :]
        self.y = y
        self.genie = genie
        self.segments = segments
        self.starts = starts
        self.tables = tables
        self.tx_cells = tx_cells
        self.fi_set = fi_set
        self.genie_channel = genie_channel
        self.tau_min = genie["path_delays"].min()
        self.tau_max = genie["path_delays"].max()
        self.streams = {}
        self.spectra = {}
        self.turns = {}
        self.thresholds = tuple(thresholds)
        self.fades = list(fades)
        self.noise_shift = noise_shift

    def base(self, index):
        """Start of the centred window of symbol 0, in OFDM samples from the segment start."""
        seg = self.segments[index]
        return seg.Ng + (self.tau_max - seg.Ng + self.tau_min) / 2

    def path_span(self, index):
        """First and last path present in the middle of every symbol of a segment."""
        seg = self.segments[index]
        delays = self.genie["path_delays"]
        S = seg.symbols
        if not self.fades:
            return np.full(S, delays.min()), np.full(S, delays.max())
        middle = self.starts[index] + 2 * (np.arange(S) * (seg.N + seg.Ng) + seg.Ng + seg.N / 2)
        present = np.stack([envelope(middle, self.fades, p) > 0.5 for p in range(len(delays))], axis=1)
        present[~present.any(axis=1)] = True
        first = np.array([delays[row].min() for row in present])
        last = np.array([delays[row].max() for row in present])
        return first, last

    def stream(self, index, frac):
        """The segment resampled at the transmit instants shifted by frac."""
        key = (index, round(frac, 6))
        if key not in self.streams:
            seg = self.segments[index]
            length = seg.symbols * (seg.N + seg.Ng) + 2 * seg.Ng + 64
            t = self.starts[index] / 2.0 + frac + np.arange(-seg.Ng - 32, length - seg.Ng - 32)
            positions = (1 + self.genie["eps"]) * (2 * t + 2 * self.genie["delay"])
            self.streams[key] = (np.stack([dsp.interpolate(self.y[:, b], positions)
                                           for b in range(self.branches)]), positions)
        return self.streams[key]

    def window_start(self, index, s, offset):
        seg = self.segments[index]
        begin = s * (seg.N + seg.Ng) + self.base(index) + offset
        whole = np.floor(begin)
        return begin - whole, int(whole) + seg.Ng + 32

    def blank_count(self, index, s, offset=0.0):
        """Samples of a symbol's window with a blanked ADC sample on either tap next to them."""
        seg = self.segments[index]
        frac, first = self.window_start(index, s, offset)
        positions = self.stream(index, frac)[1][first:first + seg.N]
        taps = np.floor(positions).astype(np.int64)[:, None] + np.arange(2)[None, :]
        inside = (taps >= 0) & (taps < len(self.blanked))
        return int(np.sum(np.any(inside & self.blanked[np.clip(taps, 0, len(self.blanked) - 1)], axis=1)))

    def spectrum(self, index, s, offset=0.0):
        """Active carriers of symbol s of both branches, window moved by offset."""
        seg = self.segments[index]
        frac, first = self.window_start(index, s, offset)
        window = self.stream(index, frac)[0][:, first:first + seg.N]
        signed, bins = P.carrier_bins(seg.mode)
        key = (seg.mode, float(offset))
        turn = self.turns.get(key)
        if turn is None:
            if len(self.turns) >= TURNS_KEPT:
                self.turns.clear()
            turn = self.turns[key] = np.exp(-2j * np.pi * signed * offset / seg.N)
        cells = np.fft.fft(window, axis=1)[:, bins]
        cells /= np.sqrt(seg.N)
        cells *= turn[None, :]
        return cells

    def segment_spectra(self, index, offsets):
        key = (index, tuple(offsets))
        if key not in self.spectra:
            self.spectra = {k: v for k, v in self.spectra.items() if k[0] != index}
            self.spectra[key] = np.stack([self.spectrum(index, s, offsets[s])
                                          for s in range(len(offsets))], axis=1)
        return self.spectra[key]

    def run(self, offsets=None, restarts=None, only=None):
        shifts = [np.zeros(seg.symbols) if offsets is None else offsets[i] for i, seg in enumerate(self.segments)]
        starts = [((() if seg.continues else (0,)) if restarts is None else restarts[i])
                  for i, seg in enumerate(self.segments)]
        results = []
        for index, seg in enumerate(self.segments):
            if only is not None and index != only:
                results.append(None)
                continue
            Y = self.segment_spectra(index, shifts[index])
            # a segment that continues the one before it (a constellation or
            # alpha change) shares its pilots across the boundary
            before = after = None
            if seg.continues:
                before = self.segment_spectra(index - 1, shifts[index - 1])[:, -PILOT_REACH:]
                before_restarts = [r - self.segments[index - 1].symbols + before.shape[1]
                                   for r in starts[index - 1]]
            if index + 1 < len(self.segments) and self.segments[index + 1].continues:
                cut = min(list(starts[index + 1]) + [PILOT_REACH])
                after = self.segment_spectra(index + 1, shifts[index + 1])[:, :cut] if cut > 0 else None
            results.append(self.estimate(index, Y, starts[index], shifts[index], before, after,
                                         before_restarts if before is not None else ()))
        return results

    def estimate(self, index, Y, restarts, offsets, before=None, after=None, before_restarts=()):
        seg = self.segments[index]
        cells = self.tx_cells[index]
        cmap = self.tables.maps[seg.mode]
        N, K, S = seg.N, seg.K, seg.symbols
        H = np.empty_like(Y)
        phase = np.zeros((self.branches, S))
        data_mask = np.stack([cmap.data[seg.phase(s)] for s in range(S)])
        if self.genie_channel:
            for b in range(self.branches):
                H[b] = np.sum(Y[b] * np.conj(cells), axis=0) / np.sum(np.abs(cells) ** 2, axis=0)
            centres, choice, spreads = np.zeros(S), np.full(S, 3), np.zeros(S)
        else:
            lead = 0 if before is None else before.shape[1]
            blocks = [Y] if before is None else [before, Y]
            blocks += [] if after is None else [after]
            extended = np.concatenate(blocks, axis=1)
            marks = [r for r in before_restarts if r >= 0] + [r + lead for r in restarts]
            turn = common_phase(extended, cmap.cp, marks or (0,))
            extended = extended * np.exp(-1j * turn)[:, :, None]
            Y, phase = extended[:, lead:lead + S], turn[:, lead:lead + S]
            grids = []
            for b in range(self.branches):
                pilots = np.zeros((extended.shape[1], K), dtype=complex)
                for s in range(extended.shape[1]):
                    sp = cmap.sp[seg.phase(s - lead)]
                    pilots[s, sp] = extended[b, s, sp] / cmap.pilot_value[sp]
                grids.append(temporal_interpolate(pilots, cmap, seg.phase(-lead), marks or (0,))[lead:lead + S])
            centres, choice, spreads = self.placement(index, grids, restarts, offsets)
            for b in range(self.branches):
                for chosen in set(choice):
                    rows = choice == chosen
                    H[b][rows] = frequency_interpolate(grids[b][rows], K, N, centres[rows], chosen)

        x, combined, weights = self.track_noise(seg, cmap, Y, H, data_mask, restarts)
        csi = np.empty((S, K), dtype=np.int64)
        mer = np.empty(S)
        tps = np.full(S, -1, dtype=np.int64)
        blanks = np.array([self.blank_count(index, s, offsets[s]) for s in range(S)])
        for s in range(S):
            data = data_mask[s]
            # the restart symbol and the one after it are scaled by their own
            # running mean over the data cells up to each cell
            if s == 0 or s in restarts or s - 1 in restarts:
                sums = np.cumsum(np.where(data, combined[s], 0.0))
                counts = np.maximum(np.cumsum(data), 1)
                first = np.argmax(data)
                sums = np.where(np.cumsum(data) > 0, sums, combined[s][first])
            else:
                sums = combined[s - 1][data_mask[s - 1]].sum()
                counts = data_mask[s - 1].sum()
            csi[s] = self.scaled_csi(combined[s], sums, counts, blanks[s], N)
            mer[s] = mer_db(x[s, data], seg.constel, seg.alpha)
            if s > 0:
                product = np.sum(Y[:, s, cmap.tps_list] * np.conj(Y[:, s - 1, cmap.tps_list]), axis=0)
                tps[s] = int(product.real.sum() < 0)

        result = SegmentResult(seg, cmap, self.tables.bitperm)
        result.Y, result.H, result.x, result.csi, result.mer, result.tps = Y, H, x, csi, mer, tps
        result.weights, result.phase = weights, phase
        result.centres, result.sets, result.spreads = centres, choice, spreads
        result.blanks = blanks
        return result

    @staticmethod
    def scaled_csi(power, sums, counts, blanks, N):
        """CSI of combined powers against a mean of sums over counts cells.

        Blanked samples shrink the count to floor(n (N - 4 B) / N), so a symbol
        with B blanked samples reads about 1 - 4 B / N lower. A count of 0 gives
        a CSI of 0.
        """
        reduced = np.floor(np.asarray(counts) * max(N - 4 * int(blanks), 0) / N)
        with np.errstate(divide="ignore", invalid="ignore"):
            value = np.where(reduced > 0, power * 64.0 * reduced / np.maximum(sums, 1e-300), 0.0)
        return np.clip(np.floor(value + 0.5), 0, 255)

    def placement(self, index, grids, restarts, offsets):
        """Interpolator centre, set and delay spread of every symbol, from the averaged profile.

        The grid ambiguity is resolved with the true middle of the paths present
        in each symbol, where the middle of presync's plateau lies. With the set
        automatic, set i is taken below threshold i and set 3 above them all,
        and set 3 also before the first response of a fill.
        """
        seg = self.segments[index]
        first, last = self.path_span(index)
        hints = (first + last) / 2 - (self.base(index) - seg.Ng)
        centres, spreads = profile_placement(grids, seg.N, restarts, hints, offsets)
        if self.fi_set is None:
            measured = ~np.isnan(spreads)
            scaled = spreads[measured] * THRESHOLD_N / seg.N
            choice = np.full(seg.symbols, len(self.thresholds))
            choice[measured] = np.searchsorted(np.asarray(self.thresholds, dtype=float), scaled, side="right")
        else:
            choice = np.full(seg.symbols, self.fi_set)
        return centres, choice, spreads

    def track_noise(self, seg, cmap, Y, H, data_mask, restarts):
        """Per-carrier, per-branch noise states in the log domain, and the combining they give.

        A symbol is combined with the states left by the one before it. A
        branch's excess over the lower branch level is the larger of its
        state's excess beyond STATE_FLOOR and its offset plus its rise over
        the other branch beyond the carrier's dead zone (or, from
        UNFLOORED_COUNT measurements on and with the offsets less than
        UNFLOORED_SPAN apart, that difference without the floor of the rises
        at 0 beyond twice the dead zone). Rises are taken against
        each branch's mean of its new states. Data and TPS residuals against
        the deciding branch's decisions then move the states by 2^-s of the
        log2 difference, with s the bit length of the carrier's count of
        measurements, at most noise_shift, and count that carrier up. Pilots
        keep their states and count. The branch means restart with every
        symbol, so the levels and offsets held for a symbol are the means over
        the whole symbol before it. The restart symbol and the one after it
        take their own levels, because the restart symbol's estimate comes
        from an incomplete pilot grid. Such a symbol sets every count to 1 and
        is weighed by the branch offsets alone, those held from the symbol
        before until HELD_OFFSET_CELLS measured cells have entered the means
        and then those of the means as they stand when each cell enters, and
        its pilot carriers take the level measured last below them. The
        deciding branch is the one with the lower l' - log2 P, its residual
        level l' against its own decision over its channel power P, branch 0
        on a tie, and it is never a branch whose offset exceeds
        DECIDE_OFFSET_MAX.
        """
        B, S, K = Y.shape
        x = np.empty((S, K), dtype=complex)
        combined = np.empty((S, K))
        weights = np.empty((S, B, K))
        floor_level = np.log2(LEVEL_FLOOR)

        # The block's AGC and r2c bring every branch to one power, and its
        # weights depend on which branch lies lower in that scale, so levels are
        # taken on each branch divided by its mean power over the segment
        scale = 1.0 / np.mean(np.abs(Y) ** 2, axis=(1, 2))
        fresh_symbols = set(restarts) | {r + 1 for r in restarts}
        state = None
        count = np.ones(K, dtype=np.int64)
        steps = np.array([state_shift(m, self.noise_shift) for m in range(COUNT_MAX + 1)])
        zones = np.array([self.rise_dead_zone(max(m, 1), self.noise_shift) for m in range(COUNT_MAX + 1)])
        mean = np.full(B, floor_level)
        state_level = np.full(B, floor_level)
        last_level = np.full(B, floor_level)
        lag = [-(-cycles // CELL_CYCLES) for cycles in MEAN_LAG_CYCLES]
        for s in range(S):
            fresh = state is None or s in fresh_symbols
            data = data_mask[s]
            measured = data | cmap.tps
            power = np.abs(H[:, s]) ** 2
            own = np.conj(H[:, s]) * Y[:, s]

            # every branch is measured against the decision of the branch whose
            # own residual stands lower over its channel power, or against its
            # own in a fresh symbol
            decision = np.zeros((B, K), dtype=complex)
            for b in range(B):
                decision[b, data] = nearest_point(own[b, data] / np.maximum(power[b, data], 1e-30),
                                                  seg.constel, seg.alpha)
            decision[:, cmap.tps] = np.where(own[:, cmap.tps].real < 0, -1.0, 1.0)
            if fresh:
                reference = decision
            else:
                # Both terms are taken in the branch's own scale, which cancels
                # except where the residual sits on the level floor. A branch
                # without a channel scores +inf, so it decides only when both lack one.
                residual = np.abs(Y[:, s] - H[:, s] * decision) ** 2 * scale[:, None]
                own_level = np.log2(np.maximum(residual, LEVEL_FLOOR))
                with np.errstate(divide="ignore"):
                    score = own_level - np.log2(power * scale[:, None])
                barred = self.offsets(mean) > DECIDE_OFFSET_MAX / STATE_UNIT
                score[barred[:, None] & (power[::-1] > 0)] = np.inf

                # argmin takes the first of equal scores, branch 0
                deciding = np.argmin(score, axis=0)
                reference = decision[deciding, np.arange(K)][None, :]
            level = np.log2(np.maximum(np.abs(Y[:, s] - H[:, s] * reference) ** 2 * scale[:, None], LEVEL_FLOOR))
            cells = level[:, measured]

            if fresh:
                track = self.restarted_means(cells)

                # each carrier sees the means over the measured cells at least lag carriers below it
                carriers = np.arange(K)
                entered = np.cumsum(measured)
                seen_cells = np.stack([np.where(carriers >= lag[b], entered[np.maximum(carriers - lag[b], 0)], 0)
                                       for b in range(B)])
                seen = np.stack([track[b, np.maximum(seen_cells[b] - 1, 0)] for b in range(B)])
                held = self.offsets(mean)[:, None]
                live = seen_cells[min(1, B - 1)] >= HELD_OFFSET_CELLS
                weight = 2.0 ** -np.where(live, self.offsets(seen), held)
                mean = state_level = track[:, -1]
            else:
                weight = 2.0 ** -self.excess(state, mean, state_level, zones[count], count >= UNFLOORED_COUNT)
                mean = self.restarted_means(cells)[:, -1]
            weight = weight * scale[:, None]
            weights[s] = weight
            combined[s] = np.sum(power * weight, axis=0)
            x[s] = np.sum(own * weight, axis=0) / np.maximum(combined[s], 1e-30)

            if fresh:
                # pilots carry the level of the nearest measured carrier below them
                below = np.maximum.accumulate(np.where(measured, np.arange(K), -1))
                carried = np.where(below >= 0, level[:, np.maximum(below, 0)], last_level[:, None])
                state = np.where(measured, level, carried)
                count = np.ones(K, dtype=np.int64)
            else:
                moved = state + (level - state) / 2.0 ** steps[count]
                state = np.where(measured, moved, state)
                count = np.where(measured, np.minimum(count + 1, COUNT_MAX), count)
                state_level = self.restarted_means(state[:, measured])[:, -1]
            last_level = cells[:, -1]
        return x, combined, weights

    @staticmethod
    def offsets(levels):
        """Offset of each branch level over the lowest, in log2 units."""
        return np.maximum(levels - levels.min(axis=0) - BRANCH_DEAD_ZONE / STATE_UNIT, 0.0)

    @staticmethod
    def rise_dead_zone(count, shift_max):
        """Dead zone of the rises, in state units, for states holding count measurements.

        It starts at RISE_DEAD_ZONE and steps toward its settled value as the
        states stepped with each measurement before, and it is the settled
        value from COUNT_MAX measurements on.
        """
        settled = STATE_UNIT + (3 * STATE_UNIT) // 2 ** shift_max
        if count >= COUNT_MAX:
            return settled
        zone = RISE_DEAD_ZONE
        for before in range(1, count):
            shift = state_shift(before, shift_max)
            zone = settled if shift == 0 else zone + (settled - zone + 2 ** (shift - 1)) // 2 ** shift
        return zone

    @classmethod
    def excess(cls, state, levels, state_levels, dead_zone, unfloored):
        """Excess of each branch and carrier over the lower branch level, in log2 units.

        state holds the states (branches by carriers), levels the branch means
        and state_levels the means of the states, all in log2 units. dead_zone
        holds each carrier's dead zone in state units, and unfloored marks
        the carriers whose difference of rises is also taken without the
        floor at 0 while the offsets lie less than UNFLOORED_SPAN apart.
        """
        unit = float(STATE_UNIT)
        offset = cls.offsets(levels)[:, None]
        zone = np.broadcast_to(np.asarray(dead_zone, dtype=float), state.shape[1:]) / unit
        above = state - state_levels[:, None]
        rise = np.maximum(above, 0.0)
        over = rise - rise[::-1]
        close = np.abs(offset - offset[::-1]) < UNFLOORED_SPAN / unit
        apart = np.where(unfloored & close, above - above[::-1] - 2 * zone, 0.0)
        beyond = np.maximum.reduce([over - zone, apart, np.zeros_like(over)])
        excess = np.maximum(state - levels.min() - STATE_FLOOR / unit, offset + beyond)
        return np.minimum(excess, EXCESS_MAX / unit)

    @staticmethod
    def restarted_means(cells):
        """Branch means after each measured cell of a symbol.

        The first cell sets the mean, and cell n after it moves the mean by
        2^-k of its difference, with k the bit length of n, at most MEAN_SHIFT,
        so the mean stays close to a plain average over the symbol.
        """
        B, count = cells.shape
        track = np.empty((B, count))
        track[:, 0] = cells[:, 0]
        for n in range(1, count):
            gain = 2.0 ** -min(int(n).bit_length(), MEAN_SHIFT)
            track[:, n] = track[:, n - 1] + (cells[:, n] - track[:, n - 1]) * gain
        return track

def state_shift(count, shift_max):
    """Step of a noise state as the shift of 2^-s, for a carrier whose states hold count measurements."""
    return shift_max if count >= COUNT_MAX else min(int(count).bit_length(), shift_max)


def combine(Y, H, weight):
    """Maximal-ratio combining over the branch axis (first axis) with per-carrier branch weights."""
    # In place, because the window search calls this for every offset it scores
    power = np.abs(H)
    power **= 2
    power *= weight
    combined = np.sum(power, axis=0)
    product = np.conj(H)
    product *= Y
    product *= weight
    x = np.sum(product, axis=0)
    x /= np.maximum(combined, 1e-30)
    return x, combined


def receive(pre, genie, segments, starts, tables, tx_cells, fi_set=3, genie_channel=False):
    """pre: (samples, branches) pre-tuner estimate in rf units."""
    return Receiver(pre, genie, segments, starts, tables, tx_cells, fi_set, genie_channel).run()
