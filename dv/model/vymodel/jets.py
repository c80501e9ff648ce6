from dataclasses import dataclass

import numpy as np

from vymodel.frames import N_PHI, N_ROWS
from vymodel.types import Candidate

N_SLOTS = 18
SLOT_SPAN = 4
PAD = 7  # rows of zero above and below for the 9x9 window and the strips


def _padded(values):
    out = np.zeros((N_ROWS + 2 * PAD, N_PHI), dtype=np.int64)
    out[PAD:PAD + N_ROWS] = values
    return out


def _at(padded, dr, dp):
    """Value at (c + dr, p + dp) for every centre (c, p), phi wrapped, rows zero-padded."""
    return np.roll(padded, -dp, axis=1)[PAD + dr:PAD + dr + N_ROWS]


def _box(padded, rows, phis):
    total = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    for dr in rows:
        for dp in phis:
            total += _at(padded, dr, dp)
    return total


def local_maximum(et):
    """The 80-neighbour test of every centre with the tie rule."""
    et = np.asarray(et, dtype=np.int64)
    padded = _padded(et)
    rows = np.arange(N_ROWS).reshape(N_ROWS, 1)
    result = np.ones((N_ROWS, N_PHI), dtype=bool)
    for dr in range(-4, 5):
        exists = (rows + dr >= 0) & (rows + dr < N_ROWS)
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
    raw_et: np.ndarray        # S minus pile-up
    is_cand: np.ndarray
    slots: list               # [row][slot] -> None or (phi, et, sat)
    candidates: list          # list[Candidate], row-major


def find_jets(et, sat, seed_threshold):
    et = np.asarray(et, dtype=np.int64)
    padded = _padded(et)
    window = range(-4, 5)
    total = _box(padded, window, window)
    top = _box(padded, range(5, 8), window)
    bottom = _box(padded, range(-7, -4), window)
    right = _box(padded, window, range(5, 8))
    left = _box(padded, window, range(-7, -4))
    window_sat = _box(_padded(np.asarray(sat, dtype=np.int64)), window, window) > 0

    strips = np.stack([top, bottom, left, right])
    pileup = strips.sum(axis=0) - strips.max(axis=0)
    raw_et = total - pileup
    lmax = local_maximum(et)
    is_cand = lmax & (et >= seed_threshold) & (raw_et > 0)

    slots = []
    candidates = []
    for row in range(N_ROWS):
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
                   local_max=lmax, raw_et=raw_et, is_cand=is_cand, slots=slots,
                   candidates=candidates)
