import math
from dataclasses import dataclass, field

from vymodel.geometry import N_PHI

HT_W = 20
MHT_W = 21
MHT2_W = 41
TRIG_W = 18
N_JETS = 12
N_MHT_TAN = 8
MHT_TAN_W = 20
DPHI_MAX = N_PHI // 2
COLUMNS_PER_QUADRANT = N_PHI // 4
COLUMNS_PER_OCTANT = N_PHI // 8


def _round(x):
    return math.floor(x + 0.5)


COS_TABLE = [_round(65536 * math.cos(2 * math.pi * (p + 0.5) / N_PHI)) for p in range(N_PHI)]
SIN_TABLE = [_round(65536 * math.sin(2 * math.pi * (p + 0.5) / N_PHI)) for p in range(N_PHI)]
MHT_TAN = [_round(math.tan(math.radians(5 * k)) * (1 << MHT_TAN_W)) for k in range(1, N_MHT_TAN + 1)]


# MHT DIRECTION
def _fold(mht_x, mht_y):
    """Quadrant and the vector turned into it, x > 0 and y >= 0."""
    if mht_x > 0 and mht_y >= 0:
        return 0, mht_x, mht_y
    if mht_x <= 0 and mht_y > 0:
        return 1, mht_y, -mht_x
    if mht_x < 0 and mht_y <= 0:
        return 2, -mht_x, -mht_y
    return 3, -mht_y, mht_x


def mht_phi(mht_x, mht_y):
    """Column 0 to 71 of the MHT direction, 0 for a zero vector."""
    if mht_x == 0 and mht_y == 0:
        return 0
    quadrant, x, y = _fold(mht_x, mht_y)
    assert x > 0 and y >= 0
    if y < x:
        column = sum(1 for t in MHT_TAN if (y << MHT_TAN_W) >= x * t)
    else:
        column = COLUMNS_PER_OCTANT + sum(1 for t in MHT_TAN if (x << MHT_TAN_W) <= y * t)
    return COLUMNS_PER_QUADRANT * quadrant + column


def dphi_mht(phi, mht_phi):
    """Wrapped column distance of a jet from the MHT column, 0 to 36."""
    d = abs(phi - mht_phi)
    return min(d, N_PHI - d)


@dataclass
class Sums:
    ht: int = 0
    mht_x: int = 0
    mht_y: int = 0
    mht2: int = 0
    ht_pass: int = 0
    mht_pass: int = 0
    mht_phi: int = 0
    dphi_mht: list = field(default_factory=lambda: [0] * N_JETS)


def energy_sums(jets, settings):
    ht = sx = sy = 0
    for j in jets:
        if not j.valid:
            continue
        if j.et < settings.ht_jet_threshold:
            continue
        if not settings.ht_eta_min <= j.row <= settings.ht_eta_max:
            continue
        ht += j.et
        sx += j.et * COS_TABLE[j.phi]
        sy += j.et * SIN_TABLE[j.phi]
    mht_x = (-sx) >> 16
    mht_y = (-sy) >> 16
    mht2 = mht_x * mht_x + mht_y * mht_y
    assert ht < (1 << HT_W) and mht2 < (1 << MHT2_W)
    assert -(1 << (MHT_W - 1)) <= mht_x < (1 << (MHT_W - 1))
    assert -(1 << (MHT_W - 1)) <= mht_y < (1 << (MHT_W - 1))
    ht_pass = sum(1 << n for n, t in enumerate(settings.ht_threshold) if ht >= t)
    mht_pass = sum(1 << n for n, t in enumerate(settings.mht2_threshold) if mht2 >= t)
    column = mht_phi(mht_x, mht_y)
    # an empty entry is taken at phi 0
    angles = [dphi_mht(j.phi if j.valid else 0, column) for j in jets]
    return Sums(ht, mht_x, mht_y, mht2, ht_pass, mht_pass, column, angles)
