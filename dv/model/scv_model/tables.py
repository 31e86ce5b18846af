"""Team carrier maps, pilot references and interleaver permutations."""

import numpy as np

from . import params as P

# 2K continual-pilot carrier indices of ETSI EN 300 744, section 4.5.3
# (Location of continual pilot carriers), Table 7
STANDARD_CP_2K = (
    0, 48, 54, 87, 141, 156, 192, 201, 255, 279, 282, 333, 432, 450, 483,
    525, 531, 618, 636, 714, 759, 765, 780, 804, 873, 888, 918, 939, 942, 969,
    984, 1050, 1101, 1107, 1110, 1137, 1140, 1146, 1206, 1269, 1323, 1377, 1491, 1683, 1704,
)


def prbs_bits(count, state):
    """Reference bits from the 11-stage generator x^11 + x^2 + 1."""
    reg = [(state >> i) & 1 for i in range(11)]
    out = np.empty(count, dtype=np.int64)
    for i in range(count):
        out[i] = reg[10]
        feedback = reg[10] ^ reg[8]
        reg = [feedback] + reg[:10]
    return out


class CarrierMap:
    """One mode's carrier structure and its derived index lists."""

    def __init__(self, mode, rng, cp_list=None):
        self.mode = mode
        self.K = P.ACTIVE[mode]
        self.N = P.FFT_SIZE[mode]
        self.D = P.DATA_CELLS[mode]
        carriers = np.arange(self.K)

        # scattered pilots, every 12th carrier shifted by 3 per phase
        self.sp = np.zeros((4, self.K), dtype=bool)
        for phase in range(4):
            self.sp[phase] = carriers % 12 == 3 * phase

        # Continual pilots sit on the every-third grid so that the data-cell
        # count is the same in all four phases. Each residue class mod 12
        # takes the share that leaves exactly D data cells.
        pilots_per_symbol = self.K - self.D - P.TPS_CARRIERS[mode]
        share = [self.sp[p].sum() + P.CONTINUAL[mode] - pilots_per_symbol for p in range(4)]
        chosen = [0, self.K - 1]
        for phase in range(4):
            pool = carriers[(carriers % 12 == 3 * phase) & (carriers != 0) & (carriers != self.K - 1)]
            need = share[phase] - sum(1 for c in chosen if c % 12 == 3 * phase)
            chosen += list(rng.choice(pool, size=need, replace=False))

        # A given list replaces the drawn one after the draws, so the TPS
        # carriers, reference bits and permutation stay those of the seed.
        if cp_list is not None:
            chosen = list(cp_list)
            for phase in range(4):
                assert sum(1 for c in chosen if c % 12 == 3 * phase) == share[phase], (mode, phase)
        self.cp_list = np.sort(np.array(chosen, dtype=np.int64))
        assert len(self.cp_list) == P.CONTINUAL[mode]
        self.cp = np.zeros(self.K, dtype=bool)
        self.cp[self.cp_list] = True

        # TPS carriers off the pilot grid
        pool = carriers[carriers % 3 != 0]
        self.tps_list = np.sort(rng.choice(pool, size=P.TPS_CARRIERS[mode], replace=False))
        self.tps = np.zeros(self.K, dtype=bool)
        self.tps[self.tps_list] = True

        state = int(rng.integers(1, 1 << 11))
        self.ref = prbs_bits(self.K, state)
        self.pilot_value = P.PILOT_BOOST * (1 - 2 * self.ref)

        self.data = np.zeros((4, self.K), dtype=bool)
        for phase in range(4):
            self.data[phase] = ~(self.sp[phase] | self.cp | self.tps)
            assert self.data[phase].sum() == self.D, (mode, phase, self.data[phase].sum())
        self.data_index = [np.nonzero(self.data[p])[0] for p in range(4)]

        self.symperm = rng.permutation(self.D)

    def kind(self, phase):
        """Cell kind per carrier for the monitor: 0 data, 1 SP, 2 CP, 3 TPS."""
        kind = np.zeros(self.K, dtype=np.int64)
        kind[self.tps] = 3
        kind[self.cp] = 2
        kind[self.sp[phase]] = 1
        return kind

    def cmap_words(self):
        words = np.zeros(self.N, dtype=np.int64)
        for phase in range(4):
            words[: self.K] |= self.sp[phase].astype(np.int64) << phase
        words[: self.K] |= self.cp.astype(np.int64) << 4
        words[: self.K] |= self.tps.astype(np.int64) << 5
        words[: self.K] |= self.ref << 6
        words[: self.K] |= 1 << 7
        return words

    def cplist_words(self):
        return np.concatenate([self.cp_list, [1 << 15]])


class Tables:
    def __init__(self, seed, continual_2k="drawn"):
        if continual_2k not in ("drawn", "standard"):
            raise ValueError(f"continual_2k must be drawn or standard, not {continual_2k!r}")
        root = np.random.SeedSequence([0x5C0F, seed])
        streams = [np.random.default_rng(s) for s in root.spawn(3)]
        cp_2k = STANDARD_CP_2K if continual_2k == "standard" else None
        self.maps = {0: CarrierMap(0, streams[0], cp_2k), 1: CarrierMap(1, streams[1])}
        self.bitperm = np.stack([streams[2].permutation(P.BITPERM_LEN) for _ in range(6)])

    def lines(self):
        out = []
        for mode, cmap in self.maps.items():
            region = P.REGION[mode]
            out += [f"cmap {region} {i} {v}" for i, v in enumerate(cmap.cmap_words())]
            out += [f"cplist {region} {i} {v}" for i, v in enumerate(cmap.cplist_words())]
            out += [f"symperm {region} {i} {v}" for i, v in enumerate(cmap.symperm)]
        flat = self.bitperm.reshape(-1)
        out += [f"bitperm - {i} {v}" for i, v in enumerate(flat)]
        return out

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines()) + "\n")
