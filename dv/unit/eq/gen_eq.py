#!/usr/bin/env python3
"""Two-branch channels with a narrowband interferer for the equalizer testbench, and the reference."""
import argparse

import numpy as np

CELL_MAX = 2047
EQ_FRAC = 9
EQ_MAX = 2047
CSI_MAX = 255
KIND_DATA, KIND_SP, KIND_CP, KIND_TPS = 0, 1, 2, 3
QPSK, QAM16, QAM64 = 0, 1, 2
ALPHA_VALUE = {0: 1, 1: 1, 2: 2, 3: 4}
GAIN_FRAC = 8
NOISE_FRAC = 7
STATE_MAX = 4095
MEAN_SHIFT = 13
MEAN_COUNT_MAX = 8191
FLOOR_MARGIN = 4 << NOISE_FRAC
LEVEL_DEAD = 32
LIVE_CELLS = 32
DEAD_FRESH = 512
DEAD_FLOOR = 128
DEAD_SPAN = 384
COUNT_MAX = 31
# Rises below the own level count once the states hold this many measurements,
# and while the branch offsets lie less than DEEP_SPAN apart
DEEP_COUNT = 4
DEEP_SPAN = 256
DECIDE_OFFSET_MAX = 512
# A cell's level of branch 0 (1) reaches the live branch levels of a cell
# accepted 17 (18) or more cycles after it
LIVE_LAG = (17, 18)
FFT_LOG2 = {0: 11, 1: 13}


def levels(constel, alpha_field):
    alpha = 1 if constel == QPSK else ALPHA_VALUE[alpha_field]
    top = {QPSK: 0, QAM16: 1, QAM64: 3}[constel]
    return alpha, [alpha + 2 * j for j in range(top + 1)]


def mean_power(constel, alpha_field):
    _, lv = levels(constel, alpha_field)
    return 2 * np.mean(np.square(lv))


def constellation(rng, n, constel, alpha_field):
    _, lv = levels(constel, alpha_field)
    pick = lambda: rng.choice(lv, n) * rng.choice([-1, 1], n)
    return (pick() + 1j * pick()) / np.sqrt(mean_power(constel, alpha_field))


def make_symbols(rng, symbols, cells, carriers_max, constel, alpha, hit_share):
    """Every symbol carries the same carriers; branch 0 has a CW interferer on a few of them."""
    rows = []
    carriers = np.sort(rng.choice(np.arange(carriers_max), cells, replace=False))
    level = rng.choice([60.0, 250.0, 600.0], cells)
    hit = rng.random(cells) < hit_share
    h_base = level * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells))) / np.sqrt(2)
    sigma = np.array([[0.04], [0.06]])
    mode = int(rng.integers(2))
    for s in range(symbols):
        kinds = rng.choice([KIND_DATA] * 8 + [KIND_SP, KIND_CP, KIND_TPS], cells)
        h = h_base * (1 + 0.05 * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells))))
        # Deep fades on one branch, a lost branch and a cell with no channel at all
        h[0, rng.random(cells) < 0.03] *= 0.01
        h[1, rng.random(cells) < 0.02] = 0
        h[:, rng.integers(cells)] = 0
        x = constellation(rng, cells, constel, alpha)
        ref = rng.integers(0, 2, cells)
        pilots = (kinds == KIND_SP) | (kinds == KIND_CP)
        x[pilots] = 4 / 3 * (1 - 2 * ref[pilots])
        tps = kinds == KIND_TPS
        x[tps] = rng.choice([1, -1], tps.sum())
        noise = sigma * level * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells)))
        noise[0, hit] += 0.5 * level[hit] * np.exp(2j * np.pi * rng.random(hit.sum()))
        y = h * x + noise
        hq = np.clip(np.round(h.real), -CELL_MAX, CELL_MAX) + 1j * np.clip(np.round(h.imag), -CELL_MAX, CELL_MAX)
        yq = np.clip(np.round(y.real), -CELL_MAX, CELL_MAX) + 1j * np.clip(np.round(y.imag), -CELL_MAX, CELL_MAX)
        restart = 1 if s == 3 else 0
        # Impulses blanked in a few symbols, one of them past the point where CSI reaches 0
        blank = int(rng.choice([0, 0, 0, 40, 300, 1023]))
        for i in range(cells):
            rows.append(dict(count=100 + s, carrier=int(carriers[i]), kind=int(kinds[i]),
                             first=int(i == 0), last=int(i == cells - 1), restart=restart, mode=mode,
                             constel=constel, alpha=alpha, ref=int(ref[i]), hit=int(hit[i]), blank=blank,
                             y=yq[:, i], h=hq[:, i], x=x[i]))
    return rows


def make_faded(rng, symbols, cells, carriers_max, constel, alpha, faded_db):
    """A flat channel on both branches, branch 0 received faded_db below branch 1 with the same noise.

    The cells are scaled as after each branch's AGC, so branch 0 carries its
    noise faded_db above branch 1's (30 dB SNR). Restarts in symbols 4 and 8
    make every fourth symbol the first one weighed by single measurements.
    """
    rows = []
    carriers = np.sort(rng.choice(np.arange(carriers_max), cells, replace=False))
    level = 250.0
    sigma = 10.0 ** (-30.0 / 20) / np.sqrt(2) * np.array([[10.0 ** (faded_db / 20)], [1.0]])
    mode = int(rng.integers(2))
    for s in range(symbols):
        kinds = rng.choice([KIND_DATA] * 8 + [KIND_SP, KIND_CP, KIND_TPS], cells)
        h = level * (1 + 0.02 * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells))))
        x = constellation(rng, cells, constel, alpha)
        ref = rng.integers(0, 2, cells)
        pilots = (kinds == KIND_SP) | (kinds == KIND_CP)
        x[pilots] = 4 / 3 * (1 - 2 * ref[pilots])
        tps = kinds == KIND_TPS
        x[tps] = rng.choice([1, -1], tps.sum())
        noise = sigma * level * (rng.standard_normal((2, cells)) + 1j * rng.standard_normal((2, cells)))
        y = h * x + noise
        hq = np.round(h.real) + 1j * np.round(h.imag)
        yq = np.clip(np.round(y.real), -CELL_MAX, CELL_MAX) + 1j * np.clip(np.round(y.imag), -CELL_MAX, CELL_MAX)
        restart = 1 if s in (4, 8) else 0
        for i in range(cells):
            rows.append(dict(count=100 + s, carrier=int(carriers[i]), kind=int(kinds[i]),
                             first=int(i == 0), last=int(i == cells - 1), restart=restart, mode=mode,
                             constel=constel, alpha=alpha, ref=int(ref[i]), hit=0, blank=0,
                             y=yq[:, i], h=hq[:, i], x=x[i]))
    return rows


# Noise tracking, exactly as doc/interface.rst states it

def grid_scale(kind, constel, alpha_field):
    """Grid scale K = round(256 k) and C = round(128 log2 k^2) of a measured cell."""
    k2 = 1.0 if kind == KIND_TPS else mean_power(constel, alpha_field)
    return int(round(256 * np.sqrt(k2))), int(round(128 * np.log2(k2)))


def axis_point(value, power, scale, alpha, top):
    """Level nearest to value / power on the grid: ring j + 1 when |value| K >= 256 (alpha + 1 + 2 j) power."""
    ring = sum(1 for j in range(top) if abs(value) * scale >= 256 * (alpha + 1 + 2 * j) * power)
    level = alpha + 2 * ring
    return -level if value < 0 else level


def log_table():
    return [round(128 * np.log2(1 + (i + 0.5) / 128)) for i in range(128)]


LOG2 = log_table()
GAIN = [round(256 * 2.0 ** (-i / 128)) for i in range(128)]


def residual_level(y, h, point, scale, scale_log):
    """128 log2 |Y - H d|^2 from integers, clamped to the state range."""
    yr = (int(y.real) * scale + 128) >> 8
    yi = (int(y.imag) * scale + 128) >> 8
    hr, hi = int(h.real), int(h.imag)
    pr, pi = point
    er = yr - (hr * pr - hi * pi)
    ei = yi - (hr * pi + hi * pr)
    power = er * er + ei * ei
    if power == 0:
        return 0
    top = power.bit_length() - 1
    index = ((power << 7) >> top) & 127
    level = 128 * top + LOG2[index] - scale_log
    return min(max(level, 0), STATE_MAX)


def log_power(power):
    """128 log2 of a positive integer from its leading one and the seven bits below it."""
    top = power.bit_length() - 1
    return 128 * top + LOG2[((power << 7) >> top) & 127]


def products(row, b):
    """conj(H) Y and |H|^2 of one branch, in integers."""
    hr, hi = int(row["h"][b].real), int(row["h"][b].imag)
    yr, yi = int(row["y"][b].real), int(row["y"][b].imag)
    return hr * yr + hi * yi, hr * yi - hi * yr, hr * hr + hi * hi


def decide(row, source):
    """Point d in grid units from the cell of branch source alone."""
    kind = row["kind"]
    scale, scale_log = grid_scale(kind, row["constel"], row["alpha"])
    nr, ni, power = products(row, source)
    if kind == KIND_TPS:
        return (axis_point(nr, power, scale, 1, 0), 0), scale, scale_log
    alpha, lv = levels(row["constel"], row["alpha"])
    top = len(lv) - 1
    return (axis_point(nr, power, scale, alpha, top), axis_point(ni, power, scale, alpha, top)), scale, scale_log


def own_level(row, b):
    """Level of branch b measured against its own decision."""
    point, scale, scale_log = decide(row, b)
    return residual_level(row["y"][b], row["h"][b], point, scale, scale_log)


def deciding_branch(row, offset):
    """The branch with the lower l_b - 128 log2 |H_b|^2, l_b its level against its own decision; a
    branch without channel only when both have none, and a branch whose level offset exceeds
    DECIDE_OFFSET_MAX only when the other has no channel."""
    power = [products(row, b)[2] for b in range(2)]
    if power[1] == 0:
        return 0
    if power[0] == 0:
        return 1
    for b in range(2):
        if offset[b] > DECIDE_OFFSET_MAX:
            return 1 - b
    score = [own_level(row, b) - log_power(power[b]) for b in range(2)]
    return 1 if score[1] < score[0] else 0


def weights(state, levels, floor, offset, count, noise_shift, init):
    """Gain and shift per branch from the excess r of doc/interface.rst (noise tracking)."""
    if init:
        excess = list(offset)
    else:
        dead = dead_zone(count, noise_shift)
        rise = [max(v - level, 0) for v, level in zip(state, levels)]
        excess = []
        for b in range(2):
            other = 1 - b
            over = max(rise[b] - rise[other] - dead, 0)
            if count >= DEEP_COUNT and abs(offset[b] - offset[other]) < DEEP_SPAN:
                apart = (state[b] - levels[b]) - (state[other] - levels[other])
                over = max(over, apart - 2 * dead)
            excess.append(min(max(offset[b] + over, state[b] - floor), STATE_MAX))
    return [GAIN[e & 127] for e in excess], [e >> NOISE_FRAC for e in excess]


def update_shift(count, noise_shift):
    """States move by 2^-s, s the bit length of the carrier's measurement count, at most S."""
    if count >= COUNT_MAX:
        return noise_shift
    return min(count.bit_length(), noise_shift)


def moved(value, target, shift):
    """value moved by 2^-shift of its distance to target, rounded as the states are."""
    if shift == 0:
        return target
    return value + ((target - value + (1 << (shift - 1))) >> shift)


def dead_zone(count, noise_shift):
    """Dead zone of the rises for states of count measurements."""
    settled = DEAD_FLOOR + (DEAD_SPAN >> noise_shift)
    if count >= COUNT_MAX:
        return settled
    zone = DEAD_FRESH
    for before in range(1, count):
        zone = moved(zone, settled, update_shift(before, noise_shift))
    return zone


class BranchMeans:
    """Mean level of each branch over the measured cells of a symbol, with the step 2^-k for k the
    bit length of the cells counted since the symbol's first measured cell, at most 13."""

    def __init__(self):
        self.acc = [0, 0]
        self.state_acc = [0, 0]
        self.count = 0
        self.fresh = False
        self.started = False
        self.pending = []

    def add(self, visible, branch, pilot, restart_cell, level, state):
        self.pending.append((visible, branch, pilot, restart_cell, level, state))

    def settle(self, cycle=None):
        """Apply every update visible by cycle, or all of them."""
        while self.pending and (cycle is None or self.pending[0][0] <= cycle):
            _, b, pilot, restart_cell, level, state = self.pending.pop(0)
            if pilot:
                self.fresh = self.fresh or restart_cell
                continue
            restart = self.fresh or restart_cell
            if restart:
                self.acc[b] = level << MEAN_SHIFT
                self.state_acc[b] = state << MEAN_SHIFT
            else:
                step = min(self.count.bit_length(), MEAN_SHIFT)
                self.acc[b] += ((level << MEAN_SHIFT) - self.acc[b]) >> step
                self.state_acc[b] += ((state << MEAN_SHIFT) - self.state_acc[b]) >> step
            if b == 1:
                self.fresh = False
                if restart:
                    self.count = 1
                    self.started = True
                else:
                    self.count = min(self.count + 1, MEAN_COUNT_MAX)

    def levels(self):
        return [a >> MEAN_SHIFT for a in self.acc]

    def state_levels(self):
        """Mean of the new states, against which a carrier's rise is taken."""
        return [a >> MEAN_SHIFT for a in self.state_acc]


def offsets(levels):
    low = min(levels)
    return [max(v - low - LEVEL_DEAD, 0) for v in levels]


def blank_count(count, blank, mode, small=False):
    """Cell count after the blank reduction, 4/N less CSI per blanked sample."""
    log2 = {0: 4, 1: 6}[mode] if small else FFT_LOG2[mode]
    keep = max(0, (1 << log2) - 4 * blank)
    return (count * keep) >> log2


def reference(rows, noise_shift, fire, small=False):
    """MRC with tracked noise weights, CSI against the previous symbol's mean, and the states.

    fire holds the cycle in which each cell was accepted, which decides how far
    the live branch levels of a symbol that starts afresh have come.
    """
    out = []
    state = {}
    ready = False
    prev = None
    run_sum = run_cnt = 0
    running = True
    init = True
    after_restart = False
    csi_after_restart = False
    recent = [0, 0]
    means = BranchMeans()
    floor = 0
    held = [0, 0]
    levels_held = [0, 0]
    state_levels = [0, 0]
    counts = {}
    for r, accepted in zip(rows, fire):
        if r["first"]:
            init = bool(r["restart"]) or after_restart or not ready
            after_restart = bool(r["restart"])
            if init:
                ready = False
            means.settle()
            levels_held = means.levels()
            state_levels = means.state_levels()
            floor = min(STATE_MAX, min(levels_held) + FLOOR_MARGIN)
            held = offsets(levels_held)
            if init:
                means.started = False
        means.settle(accepted)
        live_ready = means.started and means.count >= LIVE_CELLS
        fresh = offsets(means.levels()) if live_ready else held
        st = state.get(r["carrier"], [0, 0])
        count = counts.get(r["carrier"], 0)
        gain, shift = weights(st, state_levels, floor, fresh if init else held, count, noise_shift, init)
        num = 0
        den = 0
        for b in range(2):
            nr, ni, pw = products(r, b)
            num += complex((nr * gain[b]) >> (GAIN_FRAC + shift[b]), (ni * gain[b]) >> (GAIN_FRAC + shift[b]))
            den += (pw * gain[b]) >> (GAIN_FRAC + shift[b])
        x = 0j if den == 0 else num / den
        if r["first"]:
            running = bool(r["restart"]) or csi_after_restart or prev is None
            csi_after_restart = bool(r["restart"])
            run_sum = run_cnt = 0
        if running:
            total, cells = run_sum + den, run_cnt + 1
        else:
            total, cells = prev
        kept = blank_count(cells, r.get("blank", 0), r.get("mode", 0), small)
        csi = 0.0 if den == 0 or total == 0 else 64.0 * den * kept / total
        if r["kind"] == KIND_DATA:
            run_sum += den
            run_cnt += 1
        if r["last"] and run_cnt > 0 and run_sum > 0:
            prev = (run_sum, run_cnt)
        pick = deciding_branch(r, held)
        new = []
        levels_now = []
        for b in range(2):
            # Pilots are not measured; starting afresh they take the last data or TPS level of the branch
            if r["kind"] in (KIND_SP, KIND_CP):
                level = recent[b]
            else:
                point, scale, scale_log = decide(r, b if init else pick)
                level = residual_level(r["y"][b], r["h"][b], point, scale, scale_log)
                recent[b] = level
            levels_now.append(level)
            if init:
                new.append(level)
            elif r["kind"] in (KIND_SP, KIND_CP):
                new.append(st[b])
            else:
                new.append(moved(st[b], level, update_shift(count, noise_shift)))
        pilot = r["kind"] in (KIND_SP, KIND_CP)
        if init:
            counts[r["carrier"]] = 1
        elif not pilot:
            counts[r["carrier"]] = min(count + 1, COUNT_MAX)
        for b in range(2):
            means.add(accepted + LIVE_LAG[b], b, pilot, bool(r["first"]), levels_now[b], new[b])
        state[r["carrier"]] = new
        if r["last"]:
            ready = True
        out.append((x, csi, new))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=12)
    parser.add_argument("--cells", type=int, default=400)
    parser.add_argument("--carriers", type=int, default=6817)
    parser.add_argument("--constel", type=int, default=QAM64)
    parser.add_argument("--alpha", type=int, default=0)
    parser.add_argument("--hit", type=float, default=0.05)
    parser.add_argument("--faded", type=float, help="flat channel with branch 0 this many dB down")
    parser.add_argument("--small", action="store_true", help="build with 16-carrier maps")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.faded is None:
        rows = make_symbols(rng, args.symbols, args.cells, args.carriers, args.constel, args.alpha, args.hit)
    else:
        rows = make_faded(rng, args.symbols, args.cells, args.carriers, args.constel, args.alpha, args.faded)
    with open(args.out, "w") as f:
        f.write(f"{len(rows)}\n")
        for r in rows:
            vals = [r["count"], r["carrier"], r["kind"], r["first"], r["last"], r["restart"], r["mode"]]
            for b in range(2):
                vals += [int(r["y"][b].real), int(r["y"][b].imag)]
            for b in range(2):
                vals += [int(r["h"][b].real), int(r["h"][b].imag)]
            vals += [r["constel"], r["alpha"], r["ref"], r["hit"], r["blank"],
                     int(round(r["x"].real * 4096)), int(round(r["x"].imag * 4096))]
            f.write(" ".join(str(v) for v in vals) + "\n")


if __name__ == "__main__":
    main()
