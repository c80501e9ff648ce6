from dataclasses import dataclass

import numpy as np

from vymodel.frames import N_LANES, N_PHI, parity_bad_array
from vymodel.geometry import N_CENTRAL_ROWS, N_ROWS

# VERDICTS
GOOD = 0
DISABLED = 1
LENGTH = 2
HEADER = 3
CRC = 4
OVERFLOW = 5
LATE = 6
VERDICT_NAMES = ["good", "disabled", "length", "header", "crc", "overflow", "late"]

# QUALITY FLAGS
QF_LANE_ERROR = 1 << 0
QF_LATE = 1 << 1
QF_CRC = 1 << 2
QF_HEADER = 1 << 3
QF_LENGTH = 1 << 4
QF_OVERFLOW = 1 << 5
QF_PARITY = 1 << 6
QF_SATURATED = 1 << 7
QF_AUTO_MASKED = 1 << 8

ET_FULL = 1023
ET_CLAMP = 1022
HAD_FRAC_MAX_DEFAULT = 7
LANE_OF_PHI = np.arange(N_PHI) // 2


def link_quality(verdicts):
    """Lane bits and flags 5:0 of the quality word from the 36 lane verdicts."""
    lanes = 0
    flags = 0
    for lane, verdict in enumerate(verdicts):
        if verdict != GOOD:
            lanes |= 1 << lane
        if verdict in (LENGTH, HEADER, CRC, OVERFLOW, LATE):
            flags |= QF_LANE_ERROR
        flags |= {LATE: QF_LATE, CRC: QF_CRC, HEADER: QF_HEADER, LENGTH: QF_LENGTH,
                  OVERFLOW: QF_OVERFLOW}.get(verdict, 0)
    return flags, lanes


@dataclass
class CondEvent:
    et: np.ndarray            # (64, 72) conditioned ET
    sat: np.ndarray           # (64, 72) saturation flags
    zs_count: int
    parity_errors: int
    saturated: int
    quality_flags: int
    quality_lanes: int
    em: np.ndarray = None     # (64, 72) electromagnetic bits


def lane_good_mask(verdicts, n_rows=N_ROWS):
    good = np.array([v == GOOD for v in verdicts], dtype=bool)
    return np.broadcast_to(good[LANE_OF_PHI], (n_rows, N_PHI))


def em_bits(raw, live, eg_had_frac_max=HAD_FRAC_MAX_DEFAULT, eg_fg_veto=0):
    """Electromagnetic bit of every tower from the fraction code and fine-grain bit
    of its raw word, clear where the tower is not live (lane, parity or mask)."""
    raw = np.asarray(raw, dtype=np.int64)
    had_frac = (raw >> 10) & 7
    fine_grain = ((raw >> 13) & 1).astype(bool)
    shape_ok = (had_frac <= eg_had_frac_max) & ~(fine_grain & bool(eg_fg_veto))
    return np.asarray(live, dtype=bool) & shape_ok


def condition(raw, verdicts, manual_mask, auto_mask, hot_enable, eta_scale, zs_threshold,
              eg_had_frac_max=HAD_FRAC_MAX_DEFAULT, eg_fg_veto=0):
    """Tower conditioning of one event in the order of the specification.

    raw holds the 16-bit tower words as released (before the zeroing of bad
    lanes), manual_mask and auto_mask are (64, 72) booleans, the auto mask being
    the one left by the previous event. An array of the central rows alone (the
    version 1.1 grid), with a scale factor per row, takes the same rules.
    """
    raw = np.asarray(raw, dtype=np.int64)
    n_rows = raw.shape[0]
    assert raw.shape in ((N_ROWS, N_PHI), (N_CENTRAL_ROWS, N_PHI)) and len(verdicts) == N_LANES
    et_in = raw & 0x3FF
    sat_in = ((raw >> 14) & 1).astype(bool)
    scale = np.asarray(eta_scale, dtype=np.int64).reshape(n_rows, 1)

    lane_good = lane_good_mask(verdicts, n_rows)
    parity_bad = parity_bad_array(raw) & lane_good
    masked = np.asarray(manual_mask, dtype=bool)
    if hot_enable:
        masked = masked | np.asarray(auto_mask, dtype=bool)
    live = lane_good & ~parity_bad & ~masked
    saturated = live & (sat_in | (et_in == ET_FULL))
    scaled = np.minimum((et_in * scale) >> 8, ET_CLAMP)

    et = np.where(saturated, ET_FULL, np.where(live, scaled, 0))
    flags, lanes = link_quality(verdicts)
    if parity_bad.any():
        flags |= QF_PARITY
    if saturated.any():
        flags |= QF_SATURATED
    if hot_enable and np.asarray(auto_mask, dtype=bool).any():
        flags |= QF_AUTO_MASKED
    return CondEvent(
        et=et.astype(np.int64),
        sat=saturated,
        zs_count=int((et > zs_threshold).sum()),
        parity_errors=int(parity_bad.sum()),
        saturated=int(saturated.sum()),
        quality_flags=flags,
        quality_lanes=lanes,
        em=em_bits(raw, live, eg_had_frac_max, eg_fg_veto),
    )


def condition_settings(raw, verdicts, manual_mask, auto_mask, settings):
    """condition() with every setting taken from one settings bank."""
    return condition(raw, verdicts, manual_mask, auto_mask, settings.hot_enable, settings.eta_scale,
                     settings.zs_threshold, eg_had_frac_max=settings.eg_had_frac_max,
                     eg_fg_veto=settings.eg_fg_veto)
