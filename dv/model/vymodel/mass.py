import math
from dataclasses import dataclass, field

import numpy as np

from vymodel.geometry import DETA_MAX, ETA_POS_OFFSET, ETA_STEP, N_PHI, eta_position

N_JETS = 12
N_PAIRS = 66
N_WINDOWS = 8
N_DETA = DETA_MAX + 1
N_DPHI = N_PHI // 2 + 1
PHI_STEP_DEG = 5.0
CODE_W = 24
MANT_W = 18
EXP_BIAS = 16
CODE_SATURATED = (1 << CODE_W) - 1
A_MANT_MAX = (1 << MANT_W) - 1
A_EXP_MAX = 19
F_W = 38

PAIRS = [(i, j) for i in range(N_JETS) for j in range(i + 1, N_JETS)]


def _round(x):
    return math.floor(x + 0.5)


# TABLES
def _cosh_entry(deta):
    if deta == 0:
        return 0
    a = math.cosh(ETA_STEP * deta) - 1.0
    e = math.floor(math.log2(a * 2.0**26)) - 17
    m = min(_round(a * 2.0 ** (26 - e)), A_MANT_MAX)
    return m << e


def cosh_fields(deta):
    """(m_A, e_A) of a cosh table entry, (0, 0) for dEta 0."""
    entry = COSH_A26[deta]
    if entry == 0:
        return 0, 0
    exp = max(0, entry.bit_length() - 1 - 17)
    return entry >> exp, exp


COSH_A26 = [_cosh_entry(d) for d in range(N_DETA)]
COS_B16 = [_round((1.0 - math.cos(math.radians(PHI_STEP_DEG * p))) * 65536) for p in range(N_DPHI)]


def delta_eta(row_i, row_j):
    """dEta of two jets from the positions of their rows, 0 to 95."""
    return abs(eta_position(row_i) - eta_position(row_j))


def delta_phi(phi_i, phi_j):
    d = abs(phi_i - phi_j)
    return min(d, N_PHI - d)


# CODE
def m2_code(et_i, et_j, deta, dphi):
    f = COSH_A26[deta] + (COS_B16[dphi] << 10)
    assert f < (1 << F_W)
    if f == 0:
        return 0
    k = f.bit_length() - 1
    m_f = f >> (k - 17) if k >= 17 else f << (17 - k)
    e_f = k - 17

    p = et_i * et_j
    if p == 0:
        return 0
    n = p.bit_length() - 1
    m_p = p >> (n - 23) if n >= 23 else p << (23 - n)
    e_p = n - 23

    q = m_p * m_f
    t = q.bit_length() - 1
    assert t in (40, 41)
    m_q = q >> (t - 17)

    exp = t + e_p + e_f - 25 + EXP_BIAS
    if exp < 1:
        return 0
    if exp > 62:
        return CODE_SATURATED
    return (exp << MANT_W) | m_q


def decode(code):
    """Value of a code in ET LSB squared (the all-ones code decodes as its bits)."""
    if code == 0:
        return 0.0
    exp = (code >> MANT_W) - EXP_BIAS
    mant = code & ((1 << MANT_W) - 1)
    return math.ldexp(mant, exp - 17)


def m2_float(et_i, et_j, deta, dphi):
    """float64 reference m2 on the same ET, dEta and dPhi."""
    return _m2_float(et_i, et_j, np.float64(ETA_STEP) * deta, dphi)


def row_centre_eta(row):
    return np.float64(ETA_STEP) * (np.float64(eta_position(row)) - np.float64(ETA_POS_OFFSET))


def m2_float_rows(et_i, et_j, row_i, row_j, dphi):
    """float64 reference m2 with the eta difference taken from the row centres."""
    return _m2_float(et_i, et_j, row_centre_eta(row_i) - row_centre_eta(row_j), dphi)


def _m2_float(et_i, et_j, eta_diff, dphi):
    et_i = np.float64(et_i)
    et_j = np.float64(et_j)
    return float(2.0 * et_i * et_j * (np.cosh(np.float64(eta_diff))
                                      - np.cos(np.deg2rad(np.float64(PHI_STEP_DEG) * dphi))))


def factor_float(deta, dphi):
    """(cosh(0.087 dEta) - 1) + (1 - cos(5 deg dPhi)) in float64."""
    return float(np.cosh(np.float64(ETA_STEP) * deta) - np.cos(np.deg2rad(np.float64(PHI_STEP_DEG) * dphi)))


# PAIRS OF AN EVENT LIST
@dataclass
class Masses:
    deta: list = field(default_factory=lambda: [0] * N_PAIRS)
    code: list = field(default_factory=lambda: [0] * N_PAIRS)
    max_code: int = 0
    win_count: list = field(default_factory=lambda: [0] * N_WINDOWS)


def pair_code(a, b):
    """(code, dEta) of two listed jets."""
    if not (a.valid and b.valid):
        return 0, 0
    deta = delta_eta(a.row, b.row)
    if a.sat or b.sat:
        return CODE_SATURATED, deta
    return m2_code(a.et, b.et, deta, delta_phi(a.phi, b.phi)), deta


def pair_masses(jets, settings):
    out = Masses()
    valid = []
    for p, (i, j) in enumerate(PAIRS):
        out.code[p], out.deta[p] = pair_code(jets[i], jets[j])
        if jets[i].valid and jets[j].valid:
            valid.append(p)
    out.max_code = max((out.code[p] for p in valid), default=0)
    for w, win in enumerate(settings.window):
        out.win_count[w] = sum(
            1 for p in valid
            if win.m2_low <= out.code[p] <= win.m2_high and win.deta_low <= out.deta[p] <= win.deta_high)
    return out


def relative_error(a, b):
    """Relative error of code decoding against float64 for a valid unsaturated pair."""
    if a.sat or b.sat or not (a.valid and b.valid):
        return None
    deta = delta_eta(a.row, b.row)
    dphi = delta_phi(a.phi, b.phi)
    ref = m2_float_rows(a.et, b.et, a.row, b.row, dphi)
    got = decode(m2_code(a.et, b.et, deta, dphi))
    if ref == 0.0:
        return 0.0 if got == 0.0 else math.inf
    return abs(got - ref) / ref
