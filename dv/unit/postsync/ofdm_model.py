"""Team-made carrier maps and frequency-domain symbols for the unit tests.

The maps follow the documented structure: scattered pilots every twelfth
carrier shifted by three per symbol phase, boosted continual pilots at a fixed
list and TPS carriers off the pilot grid. They are not the broadcast standard's
tables.
"""
import numpy as np

SIZES = {
    # mode: (fft log2, carriers, continual pilots, TPS carriers)
    "2k": (11, 1705, 45, 17),
    "8k": (13, 6817, 177, 68),
    "2k_small": (4, 5, 2, 1),
    "8k_small": (6, 16, 4, 2),
}

PILOT_BOOST = 4.0 / 3.0


class CarrierMap:
    """Carrier map and continual-pilot list of one mode."""

    def __init__(self, mode, seed=7, lower_share=None):
        log2, carriers, num_cp, num_tps = SIZES[mode]
        rng = np.random.default_rng(seed)
        self.log2 = log2
        self.fft_size = 1 << log2
        self.carriers = carriers
        k = np.arange(carriers)
        self.sp = np.zeros((4, carriers), dtype=bool)
        for phase in range(4):
            self.sp[phase] = (k % 12) == 3 * phase
        if lower_share is None:
            inner = rng.choice(np.arange(1, carriers - 1), size=num_cp - 2, replace=False)
        else:
            # A list crowded into the lower half puts its centroid well off the centre
            centre = (carriers - 1) // 2
            lower = int(round(lower_share * (num_cp - 2)))
            inner = np.concatenate((
                rng.choice(np.arange(1, centre + 1), size=lower, replace=False),
                rng.choice(np.arange(centre + 1, carriers - 1), size=num_cp - 2 - lower, replace=False)))
        self.cp_list = np.sort(np.concatenate(([0, carriers - 1], inner))).astype(int)
        self.cp = np.zeros(carriers, dtype=bool)
        self.cp[self.cp_list] = True
        candidates = np.array([c for c in range(carriers) if c % 3 != 0 and not self.cp[c]])
        self.tps_list = np.sort(rng.choice(candidates, size=num_tps, replace=False))
        self.tps = np.zeros(carriers, dtype=bool)
        self.tps[self.tps_list] = True
        self.ref_bit = rng.integers(0, 2, carriers).astype(bool)
        self.grid = self.sp.any(axis=0)

    def entry(self, k):
        """8-bit table word of carrier k."""
        if k >= self.carriers:
            return 0
        word = 0
        for phase in range(4):
            word |= int(self.sp[phase, k]) << phase
        word |= int(self.cp[k]) << 4
        word |= int(self.tps[k]) << 5
        word |= int(self.ref_bit[k]) << 6
        word |= 1 << 7
        return word

    def kind(self, k, sp_phase):
        """Cell kind code: 0 data, 1 SP, 2 CP, 3 TPS."""
        if self.sp[sp_phase, k]:
            return 1
        if self.cp[k]:
            return 2
        if self.tps[k]:
            return 3
        return 0

    def pilot_value(self, k):
        return PILOT_BOOST * (1 - 2 * int(self.ref_bit[k]))


def qam16(rng, size):
    levels = np.array([-3, -1, 1, 3])
    return (rng.choice(levels, size) + 1j * rng.choice(levels, size)) / np.sqrt(10)


def symbol_cells(cmap, sp_phase, tps_state, rng):
    """Transmitted cells of one symbol, unit mean power for data."""
    cells = qam16(rng, cmap.carriers)
    pilots = cmap.sp[sp_phase] | cmap.cp
    cells[pilots] = [cmap.pilot_value(k) for k in np.nonzero(pilots)[0]]
    cells[cmap.tps] = tps_state
    return cells


def multipath(cmap, delays, gains, rng=None):
    """Channel frequency response over the carriers, delays in samples."""
    k = np.arange(cmap.carriers) - (cmap.carriers - 1) // 2
    response = np.zeros(cmap.carriers, dtype=complex)
    for delay, gain in zip(delays, gains):
        response += gain * np.exp(-2j * np.pi * k * delay / cmap.fft_size)
    return response
