from dataclasses import dataclass

N_ETA_BINS = 16
N_ET_BINS = 32
MULT_W = 18
OFFSET_W = 16
MULT_ONE = 1024
JET_ET_FULL = 0xFFFF


def et_bin(raw):
    if raw < 8:
        return raw // 2
    m = raw.bit_length() - 1
    return 2 * (m - 3) + 4 + ((raw >> (m - 1)) & 1)


def bin_edges():
    """Smallest raw ET of every ET bin."""
    edges = [0, 2, 4, 6]
    for m in range(3, 17):
        edges += [1 << m, (1 << m) + (1 << (m - 1))]
    return edges


@dataclass
class Entry:
    mult: int = MULT_ONE
    offset: int = 0  # signed


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class CalibLut:
    def __init__(self):
        self.reset()

    def reset(self):
        self.table = [[Entry() for _ in range(N_ET_BINS)] for _ in range(N_ETA_BINS)]

    def set(self, eta_bin, bin_index, mult, offset):
        assert 0 <= mult < (1 << MULT_W) and -(1 << 15) <= offset < (1 << 15)
        self.table[eta_bin][bin_index] = Entry(mult, offset)

    def write_field(self, eta_bin, bin_index, k, data):
        """One LUT window write: k = 0 takes the multiplier from bits 17:0, k = 1 the offset from 15:0."""
        e = self.table[eta_bin][bin_index]
        if k == 0:
            self.table[eta_bin][bin_index] = Entry(data & ((1 << MULT_W) - 1), e.offset)
        else:
            self.table[eta_bin][bin_index] = Entry(e.mult, to_signed(data, OFFSET_W))

    def read_field(self, eta_bin, bin_index, k):
        e = self.table[eta_bin][bin_index]
        return e.mult if k == 0 else e.offset & ((1 << OFFSET_W) - 1)

    def entry(self, eta_bin, bin_index):
        return self.table[eta_bin][bin_index]

    def calibrate(self, raw, sat, eta_bin):
        """Calibrated (ET, saturation flag) of one candidate."""
        if sat:
            return JET_ET_FULL, True
        e = self.table[eta_bin][et_bin(raw)]
        value = ((raw * e.mult) >> 10) + e.offset
        if value < 0:
            return 0, False
        if value > JET_ET_FULL:
            return JET_ET_FULL, True
        return value, False

    def calibrate_row(self, row, candidates, settings):
        return [self.calibrate(c.et, c.sat, settings.calib_bin[row]) for c in candidates]
