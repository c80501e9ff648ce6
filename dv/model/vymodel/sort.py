from dataclasses import dataclass

N_JETS = 12


@dataclass(frozen=True)
class Jet:
    valid: int = 0
    sat: int = 0
    row: int = 0
    phi: int = 0
    et: int = 0

    def word(self):
        return (self.valid << 31) | (self.sat << 30) | (self.row << 24) | (self.phi << 16) | self.et

    @classmethod
    def from_word(cls, word):
        return cls((word >> 31) & 1, (word >> 30) & 1, (word >> 24) & 0x3F, (word >> 16) & 0x7F,
                   word & 0xFFFF)

    def key(self):
        return (-self.et, self.row, self.phi)


EMPTY = Jet()


def jet_list(jets):
    """First 12 of the valid jets in list order, padded with empty slots."""
    ordered = sorted((j for j in jets if j.valid), key=Jet.key)[:N_JETS]
    return ordered + [EMPTY] * (N_JETS - len(ordered))


def calibrated_jets(candidates, settings, lut):
    """Jets of an event from its candidates (row, phi, raw ET, sat)."""
    out = []
    for c in candidates:
        et, sat = lut.calibrate(c.et, c.sat, settings.calib_bin[c.row])
        out.append(Jet(1, int(sat), c.row, c.phi, et))
    return out
