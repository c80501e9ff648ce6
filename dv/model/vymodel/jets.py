from dataclasses import dataclass

import numpy as np

from vymodel.geometry import N_PHI
from vymodel.rho import rho_term
from vymodel.types import Candidate

N_SLOTS = 18
SLOT_SPAN = 4
PAD = 7  # rows of zero above and below for the 9x9 window and the strips


def _padded(values):
    values = np.asarray(values)
    n_rows = values.shape[0]
    out = np.zeros((n_rows + 2 * PAD, N_PHI), dtype=np.int64)
    out[PAD:PAD + n_rows] = values
    return out


def _at(padded, dr, dp):
    """Value at (c + dr, p + dp) for every centre (c, p), phi wrapped, rows zero-padded."""
    n_rows = padded.shape[0] - 2 * PAD
    return np.roll(padded, -dp, axis=1)[PAD + dr:PAD + dr + n_rows]


def _box(padded, rows, phis):
    total = np.zeros((padded.shape[0] - 2 * PAD, N_PHI), dtype=np.int64)
    for dr in rows:
        for dp in phis:
            total += _at(padded, dr, dp)
    return total


def local_maximum(et):
    """The 80-neighbour test of every centre with the tie rule."""
    et = np.asarray(et, dtype=np.int64)
    n_rows = et.shape[0]
    padded = _padded(et)
    rows = np.arange(n_rows).reshape(n_rows, 1)
    result = np.ones((n_rows, N_PHI), dtype=bool)
    for dr in range(-4, 5):
        exists = (rows + dr >= 0) & (rows + dr < n_rows)
        for dp in range(-4, 5):
            if dr == 0 and dp == 0:
                continue
            neighbour = _at(padded, dr, dp)
            earlier = dr < 0 or (dr == 0 and dp < 0)
            passes = et > neighbour if earlier else et >= neighbour
            result &= passes | ~exists
    return result


@dataclass
class JetRows:
    sum: np.ndarray
    top: np.ndarray
    bottom: np.ndarray
    left: np.ndarray
    right: np.ndarray
    sat: np.ndarray
    local_max: np.ndarray
    pileup: np.ndarray        # PU of every centre
    raw_et: np.ndarray        # S minus PU
    in_range: np.ndarray      # (rows, 1) centre rows within SEED_ROW_MIN to SEED_ROW_MAX
    is_cand: np.ndarray
    slots: list               # [row][slot] -> None or (phi, et, sat)
    candidates: list          # list[Candidate], row-major


def seed_rows(n_rows, seed_row_min, seed_row_max):
    """(rows, 1) mask of the centre rows in which a jet can be declared."""
    rows = np.arange(n_rows).reshape(n_rows, 1)
    return (rows >= seed_row_min) & (rows <= seed_row_max)


def row_terms(rho, areas):
    """(rows, 1) term floor(RHO * AREA[c]) of every centre row."""
    return np.array([rho_term(rho, int(a)) for a in areas], dtype=np.int64).reshape(len(areas), 1)


def find_jets(et, sat, seed_threshold, seed_row_min=0, seed_row_max=None, pu_mode=0, rho=0, jet_area=None):
    """Jet candidates of an event. The seed-row range defaults to every row, its reset value.

    With pu_mode 1 the pile-up of every centre of row c is the term of RHO
    (4.12) and jet_area[c] (10.6) instead of the chunky donut.
    """
    et = np.asarray(et, dtype=np.int64)
    n_rows = et.shape[0]
    if seed_row_max is None:
        seed_row_max = n_rows - 1
    padded = _padded(et)
    window = range(-4, 5)
    total = _box(padded, window, window)
    top = _box(padded, range(5, 8), window)
    bottom = _box(padded, range(-7, -4), window)
    right = _box(padded, window, range(5, 8))
    left = _box(padded, window, range(-7, -4))
    window_sat = _box(_padded(np.asarray(sat, dtype=np.int64)), window, window) > 0

    strips = np.stack([top, bottom, left, right])
    if pu_mode:
        jet_area = [0] * n_rows if jet_area is None else jet_area
        pileup = np.broadcast_to(row_terms(rho, jet_area), total.shape).copy()
    else:
        pileup = strips.sum(axis=0) - strips.max(axis=0)
    raw_et = total - pileup
    lmax = local_maximum(et)
    in_range = seed_rows(n_rows, seed_row_min, seed_row_max)
    is_cand = lmax & (et >= seed_threshold) & in_range & (raw_et > 0)

    slots = []
    candidates = []
    for row in range(n_rows):
        row_slots = [None] * N_SLOTS
        for phi in np.flatnonzero(is_cand[row]):
            slot = phi // SLOT_SPAN
            if row_slots[slot] is not None:
                raise AssertionError(f"two local maxima in slot {slot} of row {row}")
            row_slots[slot] = (int(phi), int(raw_et[row, phi]), bool(window_sat[row, phi]))
            candidates.append(Candidate(row=row, phi=int(phi), et=int(raw_et[row, phi]),
                                        sat=bool(window_sat[row, phi])))
        slots.append(row_slots)
    return JetRows(sum=total, top=top, bottom=bottom, left=left, right=right, sat=window_sat,
                   local_max=lmax, pileup=pileup, raw_et=raw_et, in_range=in_range, is_cand=is_cand,
                   slots=slots, candidates=candidates)


def find_jets_settings(et, sat, settings, rho=0):
    """find_jets() with the settings of one bank and the event's RHO."""
    return find_jets(et, sat, settings.seed_threshold, settings.seed_row_min, settings.seed_row_max,
                     settings.pu_mode, rho, settings.rho_jet_area)
