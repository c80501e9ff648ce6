import math

import numpy as np

from vymodel.frames import N_PHI, N_ROWS, parity_bad_array
from vymodel.towers import lane_good_mask


class HotMonitor:
    """Occupancy counts and auto-mask bits of the 4,608 towers."""

    def __init__(self, count=None, mask=None):
        self.count = np.zeros((N_ROWS, N_PHI), dtype=np.int64) if count is None else np.array(count)
        self.mask = np.zeros((N_ROWS, N_PHI), dtype=bool) if mask is None else np.array(mask, dtype=bool)
        self.clear_pending = False

    def request_clear(self):
        self.clear_pending = True

    def mask_for_event(self):
        """Mask bits that condition the next event (those left by the previous one)."""
        return self.mask.copy()

    def update(self, raw, verdicts, hot):
        """Update after one event. hot is a dict with the HOT_* settings of its bank.

        Returns (masks_set, masks_released), the numbers of mask bits that rose
        and fell in this event.
        """
        old_mask = self.mask.copy()
        if self.clear_pending:
            self.clear_pending = False
            self.count[:] = 0
            self.mask[:] = False
            return 0, int(old_mask.sum())
        if not hot["hot_enable"]:
            return 0, 0
        raw = np.asarray(raw, dtype=np.int64)
        fires = ((raw & 0x3FF) >= hot["hot_threshold"]) | (((raw >> 14) & 1) == 1)
        counted = lane_good_mask(verdicts, raw.shape[0]) & ~parity_bad_array(raw)
        rise = np.minimum(self.count + hot["hot_rise"], 255)
        fall = np.maximum(self.count - hot["hot_fall"], 0)
        new_count = np.where(fires, rise, fall)
        new_mask = np.where(new_count >= hot["hot_mask_level"], True,
                            np.where(new_count <= hot["hot_release_level"], False, self.mask))
        self.count = np.where(counted, new_count, self.count)
        self.mask = np.where(counted, new_mask, self.mask)
        return int((self.mask & ~old_mask).sum()), int((old_mask & ~self.mask).sum())


def masking_event(mask_level, rise):
    """Index (from 0) of the first event conditioned with the mask of a tower that
    fires in every event from event 0 on."""
    return math.ceil(mask_level / rise)
