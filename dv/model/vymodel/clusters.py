from dataclasses import dataclass, field

import numpy as np

from vymodel.geometry import N_PHI, N_ROWS, central_rows
from vymodel.rho import rho_term

N_SLOTS = 36
SLOT_SPAN = 2
N_LIST = 12
N_ETA_BINS = 16
N_ISO_BINS = 16
ET_W = 14
ET_FULL = (1 << ET_W) - 1    # field of every saturated candidate
FOUND_MAX = 1023
THRESHOLD_MAX = 0xFFFF
EG = 0
TAU = 1
KINDS = ("eg", "tau")

# Neighbours of the seed test, (row offset, phi offset)
EARLIER = ((-1, -1), (-1, 0), (-1, 1), (0, -1))
LATER = ((0, 1), (1, -1), (1, 0), (1, 1))
EDGES = ((-1, 0), (1, 0), (0, -1), (0, 1))

# Packed layouts: clus_slot_t {valid, sat, iso, phi, et} and clus_t {valid, sat, iso, row, phi, et}
PHI_W = 7
ROW_W = 6
SLOT_W = 3 + PHI_W + ET_W
CLUS_W = 3 + ROW_W + PHI_W + ET_W


def iso_et_bin(field):
    """Isolation ET bin of a 14-bit candidate ET field."""
    if field < 8:
        return field // 4
    m = field.bit_length() - 1
    return min(N_ISO_BINS - 1, 2 * (m - 3) + 2 + ((field >> (m - 1)) & 1))


@dataclass(frozen=True)
class Candidate:
    row: int
    phi: int
    et: int           # ET field, 16,383 when saturated
    sat: int = 0
    iso: int = 0
    iso_sum: int = 0  # from the ET before saturation
    raw_et: int = 0   # ET before saturation

    def key(self):
        return (-self.et, self.row, self.phi)

    def word(self):
        return candidate_word(self)


@dataclass
class ClusterEvent:
    eg_slots: list            # [row][slot] -> Candidate or None
    tau_slots: list
    eg_list: list             # 12 entries, Candidate or None
    tau_list: list
    eg_found: int
    tau_found: int
    eg_candidates: list = field(default_factory=list)   # every candidate, row-major
    tau_candidates: list = field(default_factory=list)

    @classmethod
    def empty(cls):
        return cls([[None] * N_SLOTS for _ in range(N_ROWS)], [[None] * N_SLOTS for _ in range(N_ROWS)],
                   [None] * N_LIST, [None] * N_LIST, 0, 0)


# TOWER ARRAYS
def _shifted(values, dr, dp):
    """Array whose (c, p) entry is values[c + dr, p + dp], phi wrapped, zero outside the rows."""
    n_rows = values.shape[0]
    rolled = np.roll(values, -dp, axis=1)
    out = np.zeros_like(values)
    lo, hi = max(0, -dr), min(n_rows, n_rows - dr)
    out[lo:hi] = rolled[lo + dr:hi + dr]
    return out


def _exists(dr, n_rows=N_ROWS):
    """(rows, 1) mask of the centre rows whose row c + dr exists."""
    rows = np.arange(n_rows).reshape(n_rows, 1) + dr
    return (rows >= 0) & (rows < n_rows)


def box_sum(et, half):
    """Sum over rows c-half to c+half and phi p-half to p+half of every centre."""
    et = np.asarray(et)
    total = np.zeros(et.shape, dtype=np.int64)
    for dr in range(-half, half + 1):
        for dp in range(-half, half + 1):
            total += _shifted(et, dr, dp)
    return total


def seeds(et):
    """The 8-neighbour test of every tower with the tie rule of the jets, in every row."""
    et = np.asarray(et)
    n_rows = et.shape[0]
    result = np.ones(et.shape, dtype=bool)
    for offsets, earlier in ((EARLIER, True), (LATER, False)):
        for dr, dp in offsets:
            neighbour = _shifted(et, dr, dp)
            passes = et > neighbour if earlier else et >= neighbour
            result &= passes | ~_exists(dr, n_rows)
    return result


def seed_row_mask(n_rows=N_ROWS):
    """(rows, 1) mask of the rows whose seeds can be candidates: the central rows."""
    mask = np.zeros((n_rows, 1), dtype=bool)
    mask[central_rows(n_rows)] = True
    return mask


def full_table():
    return np.full((N_ETA_BINS, N_ISO_BINS), THRESHOLD_MAX, dtype=np.int64)


# CANDIDATES
def isolated(iso_sum, threshold, term=0):
    """Isolation flag: a threshold of 65,535 passes, else the sum is at most T + term."""
    return threshold == THRESHOLD_MAX or iso_sum <= threshold + term


def find_candidates(et, sat, em, calib_bin, eg_seed_threshold, tau_seed_threshold, eg_table, tau_table,
                    wsum=None, rho=0, eg_area=None, tau_area=None):
    """e/gamma and tau candidates of an event from its conditioned towers.

    et, sat and em are (64, 72), calib_bin gives the eta bin of every row,
    the tables are indexed [eta bin][isolation ET bin] and wsum holds the 9x9
    window sum of every centre (computed from et when not given). A seed in a
    forward row is no candidate, though its towers count as neighbours and in
    every sum. An array of the central rows alone has no forward row. RHO
    (4.12) and the areas per row (10.6) raise the isolation limit of each row.
    """
    et = np.asarray(et, dtype=np.int64)
    sat = np.asarray(sat, dtype=bool)
    em = np.asarray(em, dtype=bool)
    n_rows = et.shape[0]
    assert et.shape == sat.shape == em.shape == (n_rows, N_PHI) and len(calib_bin) == n_rows
    eg_table = np.asarray(eg_table, dtype=np.int64)
    tau_table = np.asarray(tau_table, dtype=np.int64)
    assert eg_table.shape == tau_table.shape == (N_ETA_BINS, N_ISO_BINS)
    wsum = box_sum(et, 4) if wsum is None else np.asarray(wsum, dtype=np.int64)

    is_seed = seeds(et) & seed_row_mask(n_rows)
    is_eg = is_seed & (et >= eg_seed_threshold) & em
    is_tau = is_seed & (et >= tau_seed_threshold)

    # e/gamma: seed plus its largest edge neighbour, saturated by either
    edge_et = [_shifted(et, dr, dp) for dr, dp in EDGES]
    edge_max = np.max(edge_et, axis=0)
    eg_raw = et + edge_max
    eg_sat = sat.copy()
    for (dr, dp), neighbour in zip(EDGES, edge_et):
        eg_sat |= (neighbour == edge_max) & _shifted(sat, dr, dp) & _exists(dr, n_rows)
    eg_iso = box_sum(et, 2) - eg_raw

    # tau: 3x3 sum, saturated by any of its towers
    tau_raw = box_sum(et, 1)
    tau_sat = box_sum(sat.astype(np.int64), 1) > 0
    tau_iso = wsum - tau_raw

    areas = [[0] * n_rows if a is None else list(a) for a in (eg_area, tau_area)]
    assert all(len(a) == n_rows for a in areas)
    kinds = (
        (is_eg, eg_raw, eg_sat, eg_iso, eg_table, areas[EG]),
        (is_tau, tau_raw, tau_sat, tau_iso, tau_table, areas[TAU]),
    )
    out = {}
    for name, (chosen, raw, saturated, iso_sum, table, area) in zip(KINDS, kinds):
        slots = [[None] * N_SLOTS for _ in range(n_rows)]
        found = []
        for row in range(n_rows):
            term = rho_term(rho, int(area[row]))
            for phi in np.flatnonzero(chosen[row]):
                phi = int(phi)
                flag = bool(saturated[row, phi])
                value = ET_FULL if flag else int(raw[row, phi])
                limit = int(table[calib_bin[row]][iso_et_bin(value)])
                total = int(iso_sum[row, phi])
                iso = isolated(total, limit, term)
                cand = Candidate(row, phi, value, int(flag), int(iso), total, int(raw[row, phi]))
                slot = phi // SLOT_SPAN
                if slots[row][slot] is not None:
                    raise AssertionError(f"two {name} candidates in slot {slot} of row {row}")
                slots[row][slot] = cand
                found.append(cand)
        out[name] = (slots, candidate_list(found), min(len(found), FOUND_MAX), found)
    return ClusterEvent(eg_slots=out["eg"][0], tau_slots=out["tau"][0], eg_list=out["eg"][1],
                        tau_list=out["tau"][1], eg_found=out["eg"][2], tau_found=out["tau"][2],
                        eg_candidates=out["eg"][3], tau_candidates=out["tau"][3])


def find_candidates_settings(et, sat, em, settings, eg_table, tau_table, rho=0, wsum=None):
    """find_candidates() with the settings of one bank and the event's RHO."""
    return find_candidates(et, sat, em, settings.calib_bin, settings.eg_seed_threshold, settings.tau_seed_threshold,
                           eg_table, tau_table, wsum, rho, settings.rho_eg_area, settings.rho_tau_area)


def candidate_list(candidates):
    """First 12 in list order, None after them."""
    ordered = sorted(candidates, key=Candidate.key)[:N_LIST]
    return ordered + [None] * (N_LIST - len(ordered))


# WORDS
def candidate_word(c):
    """32-bit candidate of the record: valid 31, sat 30, row 29:24, iso 23, phi 22:16, ET field 13:0."""
    if c is None:
        return 0
    return (1 << 31) | (c.sat << 30) | (c.row << 24) | (c.iso << 23) | (c.phi << 16) | c.et


def candidate_from_word(word):
    if not (word >> 31) & 1:
        return None
    return Candidate((word >> 24) & 0x3F, (word >> 16) & 0x7F, word & ET_FULL, (word >> 30) & 1,
                     (word >> 23) & 1)


def slot_word(c):
    """clus_slot_t of a row slot."""
    if c is None:
        return 0
    return (1 << (SLOT_W - 1)) | (c.sat << (SLOT_W - 2)) | (c.iso << (SLOT_W - 3)) | (c.phi << ET_W) | c.et


def slot_from_word(word, row):
    if not (word >> (SLOT_W - 1)) & 1:
        return None
    return Candidate(row, (word >> ET_W) & 0x7F, word & ET_FULL, (word >> (SLOT_W - 2)) & 1,
                     (word >> (SLOT_W - 3)) & 1)


def clus_word(c):
    """clus_t of a listed candidate."""
    if c is None:
        return 0
    return ((1 << (CLUS_W - 1)) | (c.sat << (CLUS_W - 2)) | (c.iso << (CLUS_W - 3))
            | (c.row << (PHI_W + ET_W)) | (c.phi << ET_W) | c.et)


def clus_from_word(word):
    if not (word >> (CLUS_W - 1)) & 1:
        return None
    return Candidate((word >> (PHI_W + ET_W)) & 0x3F, (word >> ET_W) & 0x7F, word & ET_FULL,
                     (word >> (CLUS_W - 2)) & 1, (word >> (CLUS_W - 3)) & 1)


def slot_row_value(slots):
    """clus_row_t of the 36 slots of a row, slot s in bits 24s+23:24s."""
    assert len(slots) == N_SLOTS
    return sum(slot_word(c) << (SLOT_W * s) for s, c in enumerate(slots))


def slot_row_from_value(value, row):
    mask = (1 << SLOT_W) - 1
    return [slot_from_word((value >> (SLOT_W * s)) & mask, row) for s in range(N_SLOTS)]


def list_value(entries):
    """clus_list_t of a 12-entry list, entry i in bits 30i+29:30i."""
    assert len(entries) == N_LIST
    return sum(clus_word(c) << (CLUS_W * i) for i, c in enumerate(entries))


def list_from_value(value):
    mask = (1 << CLUS_W) - 1
    return [clus_from_word((value >> (CLUS_W * i)) & mask) for i in range(N_LIST)]


def same_entry(a, b):
    """Equal as the hardware carries them (valid, sat, iso, row, phi and ET field)."""
    return candidate_word(a) == candidate_word(b)


# ISOLATION TABLES
def iso_table_addr(kind, eta_bin, et_bin):
    """Entry address on the table port: bit 8 kind, 7:4 eta bin, 3:0 isolation ET bin."""
    return (kind << 8) | (eta_bin << 4) | et_bin


def iso_window_addr(kind, eta_bin, et_bin):
    """APB address of an entry in the e/gamma (0x5000) or tau (0x5400) window."""
    return 0x5000 + 4 * iso_table_addr(kind, eta_bin, et_bin)


class IsoTables:
    """The e/gamma and tau isolation thresholds, 65,535 after reset."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.table = np.full((len(KINDS), N_ETA_BINS, N_ISO_BINS), THRESHOLD_MAX, dtype=np.int64)

    @property
    def eg(self):
        return self.table[EG]

    @property
    def tau(self):
        return self.table[TAU]

    def set(self, kind, eta_bin, et_bin, threshold):
        assert 0 <= threshold <= THRESHOLD_MAX
        self.table[kind, eta_bin, et_bin] = threshold

    def write_word(self, addr, data):
        """One table-port write: the threshold is taken from bits 15:0."""
        self.table[(addr >> 8) & 1, (addr >> 4) & 0xF, addr & 0xF] = data & THRESHOLD_MAX

    def read_word(self, addr):
        return int(self.table[(addr >> 8) & 1, (addr >> 4) & 0xF, addr & 0xF])

    def copy(self):
        other = IsoTables()
        other.table = self.table.copy()
        return other
