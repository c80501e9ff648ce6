import math
from dataclasses import dataclass

from vymodel.geometry import N_PHI

HT_W = 20
MHT_W = 21
MHT2_W = 41
TRIG_W = 18


def _round(x):
    return math.floor(x + 0.5)


COS_TABLE = [_round(65536 * math.cos(2 * math.pi * (p + 0.5) / N_PHI)) for p in range(N_PHI)]
SIN_TABLE = [_round(65536 * math.sin(2 * math.pi * (p + 0.5) / N_PHI)) for p in range(N_PHI)]


@dataclass
class Sums:
    ht: int = 0
    mht_x: int = 0
    mht_y: int = 0
    mht2: int = 0
    ht_pass: int = 0
    mht_pass: int = 0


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
    return Sums(ht, mht_x, mht_y, mht2, ht_pass, mht_pass)
