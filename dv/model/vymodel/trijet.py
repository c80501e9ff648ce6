import itertools
import math
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

from vymodel.geometry import ETA_POS_OFFSET, ETA_STEP, N_PHI, eta_position
from vymodel.mass import CODE_SATURATED, MANT_W, PAIRS, decode

N_TRIJET_JETS = 6
N_TRIPLETS = 20
N_TRIJET_WINDOWS = 4
EXP_MAX = 62
MANT_MASK = (1 << MANT_W) - 1
SUM_W = MANT_W + 2

TRIPLETS = list(itertools.combinations(range(N_TRIJET_JETS), 3))
PAIR_INDEX = {pair: index for index, pair in enumerate(PAIRS)}
TRIPLET_PAIRS = [(PAIR_INDEX[(i, j)], PAIR_INDEX[(i, k)], PAIR_INDEX[(j, k)]) for i, j, k in TRIPLETS]

assert len(TRIPLETS) == N_TRIPLETS


# CODE
def trijet_code(code_a, code_b, code_c):
    """Code of a triplet from the codes of its pairs ij, ik and jk."""
    codes = (code_a, code_b, code_c)
    assert all(0 <= c <= CODE_SATURATED for c in codes)
    if CODE_SATURATED in codes:
        return CODE_SATURATED
    exps = [c >> MANT_W for c in codes]
    mants = [c & MANT_MASK for c in codes]
    top = max(exps)

    # alignment drops the bits shifted out
    total = sum(m >> (top - e) if top - e < MANT_W else 0 for m, e in zip(mants, exps))
    assert total < (1 << SUM_W)
    if total == 0:
        return 0

    if total >= (1 << (MANT_W + 1)):
        mant, exp = total >> 2, top + 2
    elif total >= (1 << MANT_W):
        mant, exp = total >> 1, top + 1
    else:
        mant, exp = total, top
    if exp > EXP_MAX:
        return CODE_SATURATED
    return (exp << MANT_W) | mant


# TRIPLETS OF AN EVENT LIST
@dataclass
class Trijets:
    codes: list = field(default_factory=lambda: [0] * N_TRIPLETS)
    valid: list = field(default_factory=lambda: [False] * N_TRIPLETS)
    deta_max: list = field(default_factory=lambda: [0] * N_TRIPLETS)
    win_count: list = field(default_factory=lambda: [0] * N_TRIJET_WINDOWS)
    max_code: int = 0


def trijets(jets, masses, settings):
    """Codes, window counts and largest code of the 20 triplets of the first six jets.

    masses holds the pair codes and dEta of the list (vymodel.mass.pair_masses),
    settings the trijet windows (a Settings or anything with trijet_window).
    """
    out = Trijets()
    for t, ((i, j, k), pairs) in enumerate(zip(TRIPLETS, TRIPLET_PAIRS)):
        if not (jets[i].valid and jets[j].valid and jets[k].valid):
            continue
        out.valid[t] = True
        out.codes[t] = trijet_code(*(masses.code[p] for p in pairs))
        out.deta_max[t] = max(masses.deta[p] for p in pairs)
    valid = [t for t in range(N_TRIPLETS) if out.valid[t]]
    out.max_code = max((out.codes[t] for t in valid), default=0)
    for w, win in enumerate(settings.trijet_window):
        out.win_count[w] = sum(
            1 for t in valid
            if win.m2_low <= out.codes[t] <= win.m2_high
            and min(jets[n].et for n in TRIPLETS[t]) >= win.et_min
            and out.deta_max[t] <= win.deta_max)
    return out


# FLOAT64 REFERENCE
def _eta(row):
    return np.float64(ETA_STEP) * (np.float64(eta_position(row)) - np.float64(ETA_POS_OFFSET))


def _phi(column):
    return np.deg2rad((np.float64(column) + 0.5) * np.float64(360.0 / N_PHI))


def m2_float_trijet(jets):
    """Invariant mass squared of three massless jets at their row and column centres.

    Each jet becomes a float64 four-vector in the frame of the jet of largest
    ET, turned by its phi and boosted by its eta, which leaves the mass as it
    is. The light-cone sums E + pz and E - pz and the squares are then taken
    exactly, because in the lab frame E * E - pz * pz can lose 20 bits or more
    when one jet dominates or the jets are forward.
    """
    assert len(jets) == 3
    lead = max(jets, key=lambda jet: jet.et)
    plus = minus = px = py = Fraction(0)
    for jet in jets:
        et = np.float64(jet.et)
        eta = _eta(jet.row) - _eta(lead.row)
        phi = _phi(jet.phi) - _phi(lead.phi)
        plus += Fraction(float(et * np.exp(eta)))
        minus += Fraction(float(et * np.exp(-eta)))
        px += Fraction(float(et * np.cos(phi)))
        py += Fraction(float(et * np.sin(phi)))
    return float(plus * minus - px * px - py * py)


def m2_float_trijet_lab(jets):
    """The same mass from E = ET cosh(eta), px, py and pz = ET sinh(eta) summed in float64."""
    assert len(jets) == 3
    energy = px = py = pz = np.float64(0.0)
    for jet in jets:
        et = np.float64(jet.et)
        eta = _eta(jet.row)
        phi = _phi(jet.phi)
        energy += et * np.cosh(eta)
        px += et * np.cos(phi)
        py += et * np.sin(phi)
        pz += et * np.sinh(eta)
    return float(energy * energy - px * px - py * py - pz * pz)


def relative_error_trijet(jets, code):
    """Relative error of a triplet code against the float64 reference, None when saturated."""
    if code == CODE_SATURATED:
        return None
    ref = m2_float_trijet(jets)
    got = decode(code)
    if ref == 0.0:
        return 0.0 if got == 0.0 else math.inf
    return abs(got - ref) / ref
