"""Team carrier maps, pilot references and interleaver permutations."""

import numpy as np

from . import params as P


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

    def __init__(self, mode, rng):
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
    def __init__(self, seed):
        root = np.random.SeedSequence([0x5C0F, seed])
        streams = [np.random.default_rng(s) for s in root.spawn(3)]
        self.maps = {0: CarrierMap(0, streams[0]), 1: CarrierMap(1, streams[1])}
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
