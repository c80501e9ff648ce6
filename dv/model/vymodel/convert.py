import copy
from dataclasses import fields

import numpy as np

from .geometry import (N_CENTRAL_ROWS, N_ROWS, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, ROW_LAST,
                       V11_ROW_SHIFT)
from .regs import HOT_ROW_STRIDE, HOT_WINDOW, MASK_ROW_STRIDE, MASK_WINDOW, calib_bin, eta_scale
from .settings import N_ETA_BINS, Settings

V11_ROWS = N_CENTRAL_ROWS
V11_ROW_LAST = V11_ROWS - 1

# Rows of every field that holds a row index move by V11_ROW_SHIFT. Values past
# the last version 1.1 row saturate at the last row.
ROW_FIELDS = ("ht_eta_min", "ht_eta_max")
COND_ROW_FIELDS = ("eta_min", "eta_max")
ROW_LISTS = ("eta_scale", "calib_bin")


def v11_default():
    """Reset values of a version 1.1 settings set, rows numbered as in version 1.1.

    The row lists hold the central rows alone, so the set does not pack; it
    only feeds settings_from_v11().
    """
    s = Settings()
    s.eta_scale = [256] * V11_ROWS
    s.calib_bin = [(r * N_ETA_BINS) // V11_ROWS for r in range(V11_ROWS)]
    s.ht_eta_max = V11_ROW_LAST
    for cond in s.jet_cond + s.eg_cond + s.tau_cond:
        cond.eta_max = V11_ROW_LAST
    for win in s.window:
        win.deta_high = V11_ROW_LAST
    s.seed_row_min, s.seed_row_max = 0, V11_ROW_LAST
    return s


def row_from_v11(row):
    return min(row + V11_ROW_SHIFT, ROW_LAST)


def settings_from_v11(old, forward_eta_scale=None, forward_calib_bin=None):
    """Version 1.2 settings that give the version 1.1 results of old on central events.

    old holds central row lists of V11_ROWS entries. The forward rows take
    forward_eta_scale and forward_calib_bin (lists of 8 values, rows 0 to 3 then
    60 to 63) or else their reset values. SEED_ROW_MIN and SEED_ROW_MAX keep the
    jets to the central rows.
    """
    assert len(old.eta_scale) == len(old.calib_bin) == V11_ROWS
    new = Settings()
    for f in fields(Settings):
        if f.name not in ROW_LISTS:
            setattr(new, f.name, copy.deepcopy(getattr(old, f.name)))

    forward = list(range(ROW_CENTRAL_FIRST)) + list(range(ROW_CENTRAL_LAST + 1, N_ROWS))
    for name, given in (("eta_scale", forward_eta_scale), ("calib_bin", forward_calib_bin)):
        values = getattr(new, name)
        for k, value in enumerate(getattr(old, name)):
            values[k + V11_ROW_SHIFT] = value
        if given is not None:
            assert len(given) == len(forward)
            for row, value in zip(forward, given):
                values[row] = value

    for name in ROW_FIELDS:
        setattr(new, name, row_from_v11(getattr(old, name)))
    for cond in new.jet_cond + new.eg_cond + new.tau_cond:
        for name in COND_ROW_FIELDS:
            setattr(cond, name, row_from_v11(getattr(cond, name)))
    new.seed_row_min, new.seed_row_max = ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST
    return new


def towers_from_v11(array):
    """An array of the version 1.1 rows as a (64, 72) array with zero forward rows.

    Serves tower words, conditioned ET, mask bits and hot-tower counts alike.
    """
    array = np.asarray(array)
    assert array.shape[0] == V11_ROWS
    out = np.zeros((N_ROWS,) + array.shape[1:], dtype=array.dtype)
    out[ROW_CENTRAL_FIRST:ROW_CENTRAL_LAST + 1] = array
    return out


def window_addr_from_v11(addr):
    """Mask or hot-tower window address of version 1.1 in version 1.2."""
    if MASK_WINDOW <= addr < MASK_WINDOW + MASK_ROW_STRIDE * V11_ROWS:
        return addr + MASK_ROW_STRIDE * V11_ROW_SHIFT
    if HOT_WINDOW <= addr < HOT_WINDOW + HOT_ROW_STRIDE * V11_ROWS:
        return addr + HOT_ROW_STRIDE * V11_ROW_SHIFT
    raise ValueError(f"{addr:#06x} is no version 1.1 mask or hot-tower address")


def staging_addr_from_v11(addr):
    """ETA_SCALE and CALIB_BIN addresses move with their row, the others stay."""
    for first in (eta_scale(0), calib_bin(0)):
        if first <= addr < first + 4 * V11_ROWS:
            return addr + 4 * V11_ROW_SHIFT
    return addr
