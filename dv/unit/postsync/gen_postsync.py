#!/usr/bin/env python3
"""Stimulus and expected results for the scv_postsync unit test."""
import argparse
import os

import numpy as np

from ofdm_model import CarrierMap, symbol_cells, multipath

REF = {"2k": 8, "8k": 9, "2k_small": 5, "8k_small": 6}
FFT_MAX = (1 << 17) - 1
CELL_MAX = 2047
CP_LIST = {"2k": 64, "8k": 256, "2k_small": 2, "8k_small": 4}
# Common-phase jump rule of the unit, in 2^-16 turn
JUMP_FLOOR = 256
JUMP_START = 512
JUMP_MARGIN = 64
# Branch weights: CORDIC stages, largest weight shift, and how far the block's
# noise N = P - 2C may lie from the model's, in LSB of the magnitudes, because
# its rotated cells and the CORDIC's truncation of them differ from the model's.
# Every weight pair within these margins gives a candidate set of results, and
# the block must match one of them.
CORDIC_STAGES = 18
WEIGHT_MAX = 15
NOISE_MARGIN = 48
LEVEL_MARGIN = 0.0005
# Faded scenario: noise 30 dB below the clean signal on both antennas, one
# antenna's signal A dB down, and the AGC levelling that branch again
FADE_SNR_DB = 30.0
FADE_DRAWS = 400
# Timing slip per symbol of a 200 ppm clock offset at 8K, guard 1/4
SLIP_200PPM = 200e-6 * (8192 + 2048)
# Slope in turns up to which the band-centre CPE must match the applied phase
TRUTH_SLOPE = 0.12
# Slope tolerance of the testbench, and the span's, which the drift takes times its scale
SLOPE_TOL = 64
SPAN_TOL = 64
# Drift of the applied slip against the reported one, in 2^-14 sample, within TRUTH_SLOPE
DRIFT_TRUTH_TOL = 80
# Edge scenario: pilot amplitudes fall towards the band edges as a 117 ppm
# clock offset leaves them across one 8K window, and the drift must follow the
# applied slip within a fraction of it at every slope
EDGE_PPM = 117e-6
EDGE_SLIPS = [0.3, -0.6, 0.9, -1.2, 1.2]
EDGE_TOL = 0.04
# Rate scenarios: slope in turns across the half-band centroids, CPE in turns
RATE_STEPS = [(0.0, 0.0), (0.05, 0.0), (-0.05, 0.0), (0.1, 0.0), (-0.1, 0.0), (0.0, 0.03),
              (0.0, -0.05), (0.1, 0.03), (-0.1, -0.05), (0.07, 0.1), (-0.03, -0.12),
              (0.2, 0.0), (-0.2, 0.02), (0.3, -0.02)]


def rnd(x):
    return np.floor(x + 0.5)


def wrap(turns):
    return (turns + 0.5) % 1.0 - 0.5


def log_eighths(x):
    """Leading-one position in eighths, with the three bits below it as the fraction."""
    v = max(int(x), 0)
    if v == 0:
        return 0
    m = v.bit_length() - 1
    return 8 * m + (((v << 3) >> m) & 7)


def cordic_magnitude(re, im):
    """Magnitude of the block's vectoring CORDIC, with its gain and truncation."""
    x, y = (-re, -im) if re < 0 else (re, im)
    for step in range(CORDIC_STAGES):
        if y >= 0:
            x, y = x + (y >> step), y - (x >> step)
        else:
            x, y = x - (y >> step), y + (x >> step)
    return x


def branch_terms(pilots, prev, quarter):
    """Quarter magnitudes C and pilot power P of both symbols, as the block sums them."""
    y, p = np.round(pilots), np.round(prev)
    z = y * np.conj(p)
    coherent = 0
    for q in range(4):
        zq = z[quarter == q]
        coherent += cordic_magnitude(int(np.sum(rnd(zq.real / 64))), int(np.sum(rnd(zq.imag / 64))))
    power = np.sum(rnd(np.abs(y) ** 2 / 64)) + np.sum(rnd(np.abs(p) ** 2 / 64))
    return coherent, cordic_magnitude(int(power), 0)


def branch_level(coherent, power, noise_shift=0.0, scale=1.0):
    signal = 2 * coherent * scale
    total = (power + 2 * coherent) * scale
    noise = power - 2 * coherent + noise_shift
    noise = noise if noise >= 1 else 1
    return log_eighths(signal) - log_eighths(noise) - log_eighths(total)


def weight_shifts(levels):
    """Shift of each branch from its level against the best branch's, in eighths of an octave."""
    best = max(levels)
    return tuple(0 if best - v < 8 else min((best - v + 4) >> 3, WEIGHT_MAX) for v in levels)


def weight_options(terms):
    """Nominal shifts, and every shift pair within the margins of the block's magnitudes."""
    nominal = weight_shifts([branch_level(c, p) for c, p in terms])
    ranges = []
    for c, p in terms:
        levels = [branch_level(c, p, d, s) for d in (-NOISE_MARGIN, 0, NOISE_MARGIN)
                  for s in (1 - LEVEL_MARGIN, 1, 1 + LEVEL_MARGIN)]
        ranges.append(range(min(levels), max(levels) + 1))
    options = {weight_shifts((a, b)) for a in ranges[0] for b in ranges[1]}
    return nominal, options


def centroid_ratio(carriers, kc):
    """Offset of the pilot centroid from the band centre over the half-centroid spacing."""
    c = (kc - 1) // 2
    upper = carriers > c
    if upper.all() or not upper.any():
        return 0.0
    spacing = carriers[upper].mean() - carriers[~upper].mean()
    return (carriers.mean() - c) / spacing


def half_spacing(carriers, kc):
    upper = carriers > (kc - 1) // 2
    return carriers[upper].mean() - carriers[~upper].mean()


def quarters_of(carriers, kc):
    c, low, high = (kc - 1) // 2, (kc - 1) // 4, 3 * (kc - 1) // 4
    upper = carriers > c
    return 2 * upper + np.where(upper, carriers > high, carriers > low)


def outer_spacing(carriers, kc):
    """Distance between the centroids of the lowest and the highest quarter band."""
    quarter = quarters_of(carriers, kc)
    return carriers[quarter == 3].mean() - carriers[quarter == 0].mean()


def span_of(carriers, z, kc):
    """Turn from the lowest to the highest quarter band, in steps of one quarter."""
    quarter = quarters_of(carriers, kc)
    a = [np.angle(np.sum(z[quarter == q])) / (2 * np.pi) for q in range(4)]
    return wrap(a[1] - a[0]) + wrap(a[2] - a[1]) + wrap(a[3] - a[2])


def slope_of(carriers, z, kc):
    """Half-band phase slope in 2^-16 turn, unwrapped by the quarter bands and saturated."""
    upper = carriers > (kc - 1) // 2
    quarter = quarters_of(carriers, kc)
    a = [np.angle(np.sum(z[quarter == q])) / (2 * np.pi) for q in range(4)]
    half = wrap(np.angle(np.sum(z[upper])) / (2 * np.pi) - np.angle(np.sum(z[~upper])) / (2 * np.pi))
    quarters = (wrap(a[1] - a[0]) + 2 * wrap(a[2] - a[1]) + wrap(a[3] - a[2])) / 2
    if quarters - half > 0.5:
        half += 1.0
    elif quarters - half < -0.5:
        half -= 1.0
    word = int(np.clip(rnd(half * 65536), -32768, 32767))
    return word % 65536


class Scenario:
    def __init__(self, seed, name):
        self.rng = np.random.default_rng(seed)
        self.mode = name if name.endswith("small") else ("8k" if name.startswith("8k") else "2k")
        self.edge = name == "8k_edge"
        self.rate = name.endswith("rate") or self.edge
        self.cmap = CarrierMap(self.mode, lower_share=0.7 if self.rate else None)
        self.channels = [multipath(self.cmap, [0, 7, 19], g) for g in
                         ([1.0, 0.5j, -0.2], [0.8, -0.4, 0.3j])]
        # The rate scenarios use flat channels, whose pilots all weigh the same
        if self.rate:
            self.channels = [np.full(self.cmap.carriers, g) for g in (1.0, 0.7j)]
        if self.edge:
            offsets = np.arange(self.cmap.carriers) - (self.cmap.carriers - 1) // 2
            self.channels = [np.sinc(offsets * EDGE_PPM) * g for g in (1.0, 0.7j)]
        # A dead antenna: branch 1 carries only noise, levelled like a signal
        self.dead = name == "2k_dead"
        self.faded = name == "2k_faded"
        if self.dead:
            self.channels[1] = np.zeros(self.cmap.carriers, dtype=complex)
        if name == "2k_faded":
            self.channels = [np.full(self.cmap.carriers, g) for g in (1.0, np.exp(2j))]
        self.tps_state = np.ones(len(self.cmap.tps_list))
        # Symbol plan: true integer offset, tag offset, search flags, timing
        self.plan = []

        # gap: windows the framer counted but never handed over before this one.
        # flush: 1 before the handover, the window framed after the flush
        # unless stale, and 2 during the drain of this window.
        # fade: (branch, dB) of a faded antenna, whose noise is that of the other
        def add(true, tag_offset, search, wide=0, restart=0, move=0, drift=37, slip=0.0, jump=0.0,
                turn=None, gap=0, flush=0, stale=0, fade=None):
            self.plan.append(dict(true=true, tag_offset=tag_offset, search=search, wide=wide,
                                  restart=restart, move=move, drift=drift, slip=slip, jump=jump,
                                  turn=turn, gap=gap, flush=flush, stale=stale, fade=fade))

        if name == "2k_faded":
            # Branch 1 at 5 dB SNR from the first pair of an acquisition on,
            # then branch 0 16 dB down after a restart
            add(64, 0, 1, restart=1, drift=0, fade=(1, 25.0))
            add(64, 0, 1, drift=0, fade=(1, 25.0))
            for _ in range(6):
                add(64, 64, 0, fade=(1, 25.0))
            add(64, 64, 0, restart=1, fade=(0, 16.0))
            for _ in range(5):
                add(64, 64, 0, fade=(0, 16.0))
        elif name == "2k_dead":
            add(64, 0, 1, restart=1, drift=0)
            add(64, 0, 1, drift=0)
            for _ in range(6):
                add(64, 64, 0)
            add(64, 64, 0, jump=1.2)
            add(64, 64, 0)
        elif name == "2k":
            add(64, 0, 1, restart=1, drift=0)
            add(64, 0, 1, drift=0)
            add(64, 64, 0)
            add(64, 64, 0, move=2)
            add(64, 64, 0)
            # A common-phase step of 1.2 rad, as a frequency step leaves it
            add(64, 64, 0, jump=1.2)
            add(64, 64, 0)
            add(-129, 0, 1, wide=1, restart=1)
            add(-129, 0, 1, wide=1)
            add(-129, -129, 0)
            add(128, 0, 1, restart=1)
            add(128, 0, 1)
            add(128, 128, 0)
            add(-64, 0, 1, restart=1)
            add(-64, 0, 1)
            # One carrier outside the narrow window: no peak stands out and
            # nothing is found. Both symbols restart the pilot history, because
            # the CPE of misaligned pilots is noise that the model cannot
            # match to the LSB.
            add(-129, 0, 1, restart=1)
            add(-129, 0, 1, restart=1)
        elif name == "2k_resync":
            add(64, 0, 1, restart=1, drift=0)
            add(64, 0, 1, drift=0)
            # Re-synchronization while the next window was collected: it is
            # aborted, and the first window of the new acquisition has no pair
            add(64, 0, 1, drift=0, gap=1, flush=1)
            add(64, 0, 1, drift=0)
            add(64, 64, 0)
            add(64, 64, 0)
            # A window dropped as an overrun
            add(64, 64, 0, gap=1)
            add(64, 64, 0)
            # A flush with the window before it still in flight, which must
            # not become the pair of the next count
            add(64, 64, 0, flush=1, stale=1)
            add(64, 64, 0)
            add(64, 64, 0)
            # A flush during the drain of a search window that found the offset
            add(64, 0, 1, drift=0)
            add(64, 0, 1, drift=0, flush=2)
            add(64, 0, 1, drift=0)
            add(64, 0, 1, drift=0)
            add(64, 64, 0)
            # A flush during the drain of a paired window
            add(64, 64, 0, flush=2)
            add(64, 64, 0)
            add(64, 64, 0)
        elif self.edge:
            add(64, 64, 0, restart=1, drift=0, turn=0.0)
            for slip in EDGE_SLIPS:
                add(64, 64, 0, drift=0, slip=slip, turn=0.0)
        elif self.rate:
            # Pure rate offsets, pure frequency offsets and both together. A
            # slip of tau samples per symbol turns the pilots by tau / N turn per
            # carrier, and no common phase is added but the given one.
            spacing = half_spacing(self.cmap.cp_list, self.cmap.carriers)
            add(64, 64, 0, restart=1, drift=0, turn=0.0)
            for slope, turn in RATE_STEPS:
                add(64, 64, 0, drift=0, slip=slope * self.cmap.fft_size / spacing, turn=turn)
        elif name.endswith("small"):
            # Small build: no search, the window moves and the drift turns the ramp
            add(0, 0, 0, restart=1, drift=0)
            add(0, 0, 0)
            add(0, 0, 0, move=1)
            add(0, 0, 0)
        else:
            # Uncompensated 200 ppm slip turns the pilot products across the band
            add(64, 0, 1, restart=1, drift=0, slip=SLIP_200PPM)
            add(64, 0, 1, drift=0, slip=SLIP_200PPM)
            add(64, 64, 0, drift=0, slip=SLIP_200PPM)

    def clean_scatter(self, drift_scale, sigma):
        """Standard deviation of the slope and drift words of a clean flat branch alone."""
        cm = self.cmap
        kc = cm.carriers
        pilots = 400.0 * np.array([cm.pilot_value(k) for k in cm.cp_list])
        slopes, drifts = [], []
        for _ in range(FADE_DRAWS):
            noise = [self.rng.normal(0, sigma, (2, len(pilots))) for _ in range(2)]
            y = pilots + noise[0][0] + 1j * noise[0][1]
            p = pilots + noise[1][0] + 1j * noise[1][1]
            z = y * np.conj(p)
            slopes.append((slope_of(cm.cp_list, z, kc) + 32768) % 65536 - 32768)
            drifts.append(span_of(cm.cp_list, z, kc) * 65536 * drift_scale)
        return int(np.ceil(np.std(slopes))), int(np.ceil(np.std(drifts)))

    def run(self, out_dir):
        cm = self.cmap
        n, kc, c = cm.fft_size, cm.carriers, (cm.carriers - 1) // 2
        ratio = centroid_ratio(cm.cp_list, kc)
        # The drift in 2^-14 sample per symbol is the span brought to an
        # outer quarter-band spacing of N/4
        drift_scale = n / (4 * outer_spacing(cm.cp_list, kc))
        drift_tol = int(np.ceil(SPAN_TOL * drift_scale)) + 2
        ref = REF[self.mode]
        mode_bit = 1 if self.mode.startswith("8k") else 0
        slip = 0.0
        k = np.arange(kc)
        stim, cells_out, results, tps_out = [], [], [], []
        quarter = quarters_of(cm.cp_list, kc)
        weight_log = []
        fade_noise = 10 ** (-FADE_SNR_DB / 10)
        fade_sigma = 400.0 * np.sqrt(fade_noise / 2)
        clean_scatter = self.clean_scatter(drift_scale, fade_sigma) if self.faded else (0, 0)
        cp_state = None          # (mode, applied offset, stored pilots per branch, count)
        tps_prev = None
        search_state = None      # (mode, tag offset, count)
        fence = None             # count of the last window framed before a flush
        count = 99
        cpe_abs = np.zeros(2)
        jump_state = None        # (previous mean CPE, running mean jump), None after a restart
        jump_sure = True
        drift_acc = 0
        common_phase = 0.0
        win_offset = 0
        for m, step in enumerate(self.plan):
            count += 1 + step["gap"]
            sp_phase = count % 4
            restart = step["restart"]
            frame_count = 0
            # A flush forgets every stored window and the timing ramp
            if step["flush"] == 1:
                frame_count = count if step["stale"] else count - 1
                fence = frame_count
                cp_state = search_state = tps_prev = jump_state = None
                jump_sure = True
                drift_acc = 0
            fresh = fence is None or count > fence
            if fresh:
                fence = None
            win_offset += step["move"]
            timing_drift = step["drift"]
            slip += step["slip"]
            if step["turn"] is None:
                phase_step = self.rng.normal(0, 0.15) + step["jump"]
            else:
                phase_step = 2 * np.pi * step["turn"]
            common_phase += phase_step
            bits = self.rng.integers(0, 2, len(cm.tps_list))
            self.tps_state = self.tps_state * (1 - 2 * bits)
            tx = symbol_cells(cm, sp_phase, self.tps_state, self.rng)
            drift_acc = 0 if restart else drift_acc + timing_drift
            tau_true = win_offset + drift_acc / 1024.0 + slip
            ramp = 2 * np.pi * (k - c) * tau_true / n
            exps = [ref - 4 + (m % 3), ref - 3 - (m % 2)] if m != 4 else [ref + 1, ref - 5]
            buffers = []
            for b in range(2):
                level, agc = 1.0, 1.0
                sigma = 280 if (self.dead and b == 1) else (5 if self.rate else 15)
                if step["fade"] is not None:
                    sigma = fade_sigma
                    if b == step["fade"][0]:
                        level = 10 ** (-step["fade"][1] / 20)
                    agc = np.sqrt((1 + fade_noise) / (level ** 2 + fade_noise))
                y = 400.0 * level * tx * self.channels[b] * np.exp(1j * (ramp + common_phase + 0.3 * b))
                y += (self.rng.normal(0, sigma, kc) + 1j * self.rng.normal(0, sigma, kc))
                y *= agc
                buf = (self.rng.normal(0, 15, n) + 1j * self.rng.normal(0, 15, n))
                bins = (k - c + step["true"]) % n
                buf[bins] = y
                scale = 2.0 ** (ref - exps[b])
                raw = buf * scale
                word = np.clip(rnd(raw.real), -FFT_MAX - 1, FFT_MAX) + 1j * np.clip(rnd(raw.imag), -FFT_MAX - 1, FFT_MAX)
                buffers.append(word)
            if step["flush"] == 2:
                frame_count = count
            stim.append((count, sp_phase, win_offset, step, restart, timing_drift, exps, buffers,
                         frame_count))

            # Reference model of the unit
            searched = step["search"] == 1
            in_window = abs(step["true"] - step["tag_offset"]) <= (129 if step["wide"] else 128)
            int_valid = (searched and in_window
                         and search_state == (self.mode, step["tag_offset"], count - 1))
            search_state = (self.mode, step["tag_offset"], count) if searched and fresh else None
            applied = step["true"] if int_valid else step["tag_offset"]
            tau = win_offset + drift_acc / 1024.0
            theta = 2 * np.pi * (k - c) * tau / n
            bins = (k - c + applied) % n
            y = [buffers[b][bins] * 2.0 ** (exps[b] - ref) for b in range(2)]
            pilots = [y[b][cm.cp_list] * np.exp(-1j * theta[cm.cp_list]) for b in range(2)]
            prev_ok = (cp_state is not None and cp_state[0] == self.mode and cp_state[1] == applied
                       and cp_state[3] == count - 1 and not restart)
            increments = np.zeros(2)
            combined = 0.0
            combined_sure = True
            slope_word = 0
            span = 0.0
            outcomes = []
            clean_slope = clean_drift = -1
            if prev_ok:
                products = [pilots[b] * np.conj(cp_state[2][b]) for b in range(2)]
                # Weights of this symbol, from the noise of its own pilot
                # pairs, and the other shift pairs within the margins of the
                # block's magnitudes
                terms = [branch_terms(pilots[b], cp_state[2][b], quarter) for b in range(2)]
                shifts, options = weight_options(terms)
                outcomes = [products[0] * 2.0 ** -o[0] + products[1] * 2.0 ** -o[1]
                            for o in sorted(options)]
                z = products[0] * 2.0 ** -shifts[0] + products[1] * 2.0 ** -shifts[1]
                slope_word = slope_of(cm.cp_list, z, kc)
                span = span_of(cm.cp_list, z, kc)
                combined = np.angle(np.sum(z))
                weight_log.append(shifts)
                # The clean branch alone, whose scatter bounds the combined
                # slope and drift when the other antenna is faded
                if step["fade"] is not None:
                    clean = products[1 - step["fade"][0]]
                    clean_slope = slope_of(cm.cp_list, clean, kc)
                    clean_drift = int(np.clip(rnd(span_of(cm.cp_list, clean, kc) * 65536 * drift_scale),
                                              -32767, 32767)) % 65536
                # A sum that the timing ramp has mostly cancelled turns with
                # the rounding of every product
                energy = sum(np.sum(np.abs(p)) for p in products)
                combined_sure = abs(np.sum(z)) >= energy / 4
            for b in range(2):
                if prev_ok:
                    increments[b] = np.angle(np.sum(pilots[b] * np.conj(cp_state[2][b])))
                    cpe_abs[b] += increments[b]
                else:
                    cpe_abs[b] = 0.0
            cp_state = (self.mode, applied, pilots, count) if fresh else None
            cells = []
            for b in range(2):
                v = y[b] * np.exp(-1j * (cpe_abs[b] + theta))
                cells.append(np.clip(rnd(v.real), -CELL_MAX - 1, CELL_MAX)
                             + 1j * np.clip(rnd(v.imag), -CELL_MAX - 1, CELL_MAX))
            for kk in range(kc):
                cells_out.append((count, kk, cm.kind(kk, sp_phase), int(cm.ref_bit[kk]),
                                  int(cm.grid[kk]), int(kk == 0), int(kk == kc - 1),
                                  int(cells[0][kk].real), int(cells[0][kk].imag),
                                  int(cells[1][kk].real), int(cells[1][kk].imag)))
            tps_ok = tps_prev is not None and prev_ok
            tps_now = [cells[b][cm.tps_list] for b in range(2)]
            if tps_ok:
                for i in range(len(cm.tps_list)):
                    value = sum(tps_now[b][i].real * tps_prev[b][i].real
                                + tps_now[b][i].imag * tps_prev[b][i].imag for b in range(2))
                    tps_out.append((count, int(np.floor(value / 4)), int(i == len(cm.tps_list) - 1)))
            tps_prev = tps_now if fresh else None
            turn = 1 << 16

            # Reported CPEs are the phase at the band centre: the slope's share
            # at the pilot centroid comes off the angle of each pilot sum
            def words(zo):
                slope = slope_of(cm.cp_list, zo, kc)
                signed = (slope + turn // 2) % turn - turn // 2
                share = signed * ratio / turn
                drift = int(np.clip(rnd(span_of(cm.cp_list, zo, kc) * turn * drift_scale),
                                    -32767, 32767)) % turn
                angle = np.angle(np.sum(zo)) / (2 * np.pi)
                return (slope, drift, int(rnd((angle - share) * turn)) % turn,
                        int(rnd(angle * turn)) % turn,
                        *[int(rnd((increments[b] / (2 * np.pi) - share) * turn)) % turn
                          for b in range(2)])

            def distance(a, b):
                return abs((a - b + turn // 2) % turn - turn // 2)

            slope_signed = (slope_word + turn // 2) % turn - turn // 2
            drift_word = int(np.clip(rnd(span * turn * drift_scale), -32767, 32767)) % turn
            share = slope_signed * ratio / turn
            cpe_words = [int(rnd((increments[b] / (2 * np.pi) - share) * turn)) % turn
                         for b in range(2)] if prev_ok else [0, 0]
            centre_word = int(rnd((combined / (2 * np.pi) - share) * turn)) % turn if prev_ok else 0
            checked_word = centre_word if combined_sure else -1
            # Results of the other weight pairs the model cannot tell apart
            candidates = []
            combined_spread = 0
            if prev_ok:
                nominal = words(z)
                for zo in outcomes:
                    other = words(zo)
                    combined_spread = max(combined_spread, distance(other[3], nominal[3]))
                    if other != nominal and other not in candidates:
                        candidates.append(other)
            # The applied common phase, where the linear rule holds
            truth_word = -1
            drift_truth = -1
            drift_truth_tol = DRIFT_TRUTH_TOL
            if self.rate and prev_ok and abs(slope_signed) <= TRUTH_SLOPE * turn:
                truth_word = int(rnd(wrap(phase_step / (2 * np.pi)) * turn)) % turn
                drift_truth = int(rnd(step["slip"] * 16384)) % turn
            # The band-centre CPE takes the centroid at equal pilot power, so
            # only the drift is held to the applied phase here
            if self.edge and prev_ok:
                truth_word = -1
                drift_truth = int(rnd(step["slip"] * 16384)) % turn
                drift_truth_tol = DRIFT_TRUTH_TOL + int(EDGE_TOL * abs(step["slip"]) * 16384)
            # The jump rule compares the angles of the pilot sums as they are
            combined_word = int(rnd(combined / (2 * np.pi) * turn)) % turn
            # Common-phase jump on the combined CPE, modulo one turn: -1 where
            # the model cannot call it to the LSB. The weight candidates move
            # the jump by up to the spread of this angle and the one before,
            # and the running mean by a quarter of that per symbol.
            jumped = 0
            if prev_ok:
                # The first symbol after a restart has no CPE to compare with
                if jump_state:
                    previous, running, previous_spread, running_spread = jump_state
                    jump = abs((combined_word - previous + turn // 2) % turn - turn // 2)
                    limit = JUMP_FLOOR + 3 * running
                    jumped = int(jump > limit)
                    margin = JUMP_MARGIN + combined_spread + previous_spread + 3 * running_spread
                    jump_sure = jump_sure and abs(jump - limit) > margin
                    running += (min(jump, limit) - running) >> 2
                    running_spread = (3 * running_spread + combined_spread + previous_spread) / 4
                else:
                    running = JUMP_START
                    running_spread = 0
                jump_state = (combined_word, running, combined_spread, running_spread)
                if not jump_sure:
                    jumped = -1
            else:
                jump_state = None
                jump_sure = True
            for row in range(len(cells_out) - kc, len(cells_out)):
                cells_out[row] = cells_out[row] + (jumped,)
            # Pilot power only shows the pattern when the offset is right
            expected_phase = sp_phase if applied == step["true"] else -1
            # Pilot power decides only when every pattern has about as many pilots
            counts = cm.sp.sum(axis=1)
            if counts.min() < 0.9 * counts.max():
                expected_phase = -1
            # A flush in the drain leaves the cells and the TPS cells as they
            # are, but the result reads as unpaired
            paired = prev_ok
            if step["flush"] == 2:
                paired = int_valid = False
                cpe_words, slope_word, drift_word, checked_word = [0, 0], 0, 0, 0
                candidates = []
                truth_word = drift_truth = -1
                fence = count
                cp_state = search_state = tps_prev = jump_state = None
                jump_sure = True
                drift_acc = 0
            if step["flush"] == 2 or not prev_ok:
                clean_slope = clean_drift = -1
            results.append((count, cpe_words[0], cpe_words[1], int(int_valid), applied, expected_phase,
                            slope_word, int(paired), jumped, checked_word, truth_word, drift_word,
                            drift_tol, drift_truth, drift_truth_tol, clean_slope,
                            SLOPE_TOL + clean_scatter[0], clean_drift, drift_tol + clean_scatter[1],
                            len(candidates))
                           + tuple(w if i != 2 or combined_sure else -1
                                   for other in candidates for i, w in enumerate(
                                       (other[0], other[1], other[2], other[4], other[5]))))

        if self.faded:
            print(f"clean-branch scatter: slope {clean_scatter[0]}, drift {clean_scatter[1]}; "
                  f"weight shifts {weight_log}")
        with open(os.path.join(out_dir, "stim.txt"), "w") as f:
            f.write(f"{len(stim)}\n")
            for count, sp_phase, win, step, restart, drift, exps, buffers, frame_count in stim:
                f.write(f"{count} {mode_bit} {sp_phase} {win} {step['tag_offset']} {restart} "
                        f"{step['search']} {step['wide']} {drift} {exps[0]} {exps[1]} "
                        f"{step['flush']} {frame_count}\n")
                for i in range(n):
                    f.write(f"{int(buffers[0][i].real)} {int(buffers[0][i].imag)} "
                            f"{int(buffers[1][i].real)} {int(buffers[1][i].imag)}\n")
        with open(os.path.join(out_dir, "tables.txt"), "w") as f:
            entries = []
            for kk in range(n):
                entries.append((0, mode_bit, kk, cm.entry(kk)))
            for i in range(CP_LIST[self.mode]):
                if i < len(cm.cp_list):
                    word = int(cm.cp_list[i]) | ((1 << 15) if i == len(cm.cp_list) - 1 else 0)
                else:
                    word = 1 << 15
                entries.append((1, mode_bit, i, word))
            f.write(f"{len(entries)}\n")
            for sel, region, addr, word in entries:
                f.write(f"{sel} {region} {addr} {word}\n")
        with open(os.path.join(out_dir, "exp_cells.txt"), "w") as f:
            f.write(f"{len(cells_out)}\n")
            for row in cells_out:
                f.write(" ".join(str(v) for v in row) + "\n")
        with open(os.path.join(out_dir, "exp_results.txt"), "w") as f:
            f.write(f"{len(results)}\n")
            for row in results:
                f.write(" ".join(str(v) for v in row) + "\n")
        with open(os.path.join(out_dir, "exp_tps.txt"), "w") as f:
            f.write(f"{len(tps_out)}\n")
            for row in tps_out:
                f.write(" ".join(str(v) for v in row) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", choices=["2k", "2k_dead", "2k_faded", "2k_resync", "8k_slip", "2k_rate",
                                                     "8k_rate", "8k_edge", "2k_small", "8k_small"],
                        default="2k")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    Scenario(args.seed, args.scenario).run(args.out)


if __name__ == "__main__":
    main()
