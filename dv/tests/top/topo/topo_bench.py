import math

import numpy as np

import vytb  # noqa: F401
from forward.forward_bench import Towers, always_settings, require
from vymodel import mass, sums, towers, trijet
from vymodel.calib import CalibLut
from vymodel.geometry import N_LANES, N_PHI, N_ROWS
from vymodel.record import JET_WORD0, PAIR_WORD0
from vymodel.sort import EMPTY, Jet, calibrated_jets, jet_list
from vytb.top import event_front

ACCURACY = 2.0 ** -11
COLUMN_RAD = 2.0 * math.pi / N_PHI
BOUNDARY_RAD = 2.0 ** -20      # float64 atan2 decides the column farther than this from a boundary
CODE_SATURATED = mass.CODE_SATURATED
JET_ET_FULL = 0xFFFF
MHT_W = 21
N_TRIJET_WINDOWS = 4
TRIJET_JETS = 6

# RECORD WORD 59 AND SUMS
REC_TOPO_WORD = 59
TOPO_CODE_MASK = (1 << 24) - 1
TOPO_COUNT_LSB = 24
TOPO_COUNT_STRIDE = 8
TOPO_COUNT_MASK = 0x1F
TOPO_PHI_LSB = 56
TOPO_PHI_MASK = 0x7F
TOPO_USED = (TOPO_CODE_MASK | sum(TOPO_COUNT_MASK << (TOPO_COUNT_LSB + TOPO_COUNT_STRIDE * t)
                                  for t in range(N_TRIJET_WINDOWS)) | (TOPO_PHI_MASK << TOPO_PHI_LSB))


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def record_topo(words):
    """(largest trijet code, window counts, MHT_PHI, bits outside the fields) of record word 59."""
    word = words[REC_TOPO_WORD]
    counts = [(word >> (TOPO_COUNT_LSB + TOPO_COUNT_STRIDE * t)) & TOPO_COUNT_MASK for t in range(N_TRIJET_WINDOWS)]
    return word & TOPO_CODE_MASK, counts, (word >> TOPO_PHI_LSB) & TOPO_PHI_MASK, word & ~TOPO_USED


def record_mht(words):
    return signed(words[8] >> 32, MHT_W), signed(words[9], MHT_W)


def record_jets(words):
    return [Jet.from_word((words[JET_WORD0 + k // 2] >> (32 * (k % 2))) & 0xFFFFFFFF) for k in range(12)]


def record_pairs(words):
    """(dEta, code) of the 66 pairs of a record."""
    out = []
    for p in range(66):
        half = (words[PAIR_WORD0 + p // 2] >> (32 * (p % 2))) & 0xFFFFFFFF
        out.append(((half >> 24) & 0x7F, half & 0xFFFFFF))
    return out


def records_by_bcid(bench):
    return {(words[0] >> 44) & 0xFFF: words for _, words in bench.records if words}


# MODEL RESULTS
def trijets_of(exp):
    return exp.result.trijets


def jet_mht_counts_of(exp):
    return exp.result.jet_mht_counts


def listed(exp):
    return [(j.row, j.phi, j.et, j.sat) for j in exp.result.jets if j.valid]


# STIMULUS
def jet_towers(jets):
    """Isolated single towers, one per jet: (row, phi, ET) or (row, phi, ET, sat)."""
    t = Towers()
    for spec in jets:
        row, phi, et = spec[:3]
        t.put(row, phi, et, sat=len(spec) > 3 and spec[3])
    return t


def planned(jets):
    """The list the single towers of jets give, sorted as the jet sorter sorts."""
    out = [(r, p % N_PHI, JET_ET_FULL if len(s) > 3 and s[3] else e, int(len(s) > 3 and bool(s[3])))
           for s in jets for r, p, e in [s[:3]]]
    return sorted(out, key=lambda j: (-j[2], j[0], j[1]))[:12]


def require_listed(exp, jets, what=""):
    got = [(r, p, e, int(s)) for r, p, e, s in listed(exp)]
    want = planned(jets)
    require(got == want, f"{what} listed {got}, the towers should give {want}")


def mht_components(jets):
    """MHT_X and MHT_Y of the single-tower jets (every jet in the sums, as at reset)."""
    sx = sy = 0
    for spec in jets:
        row, phi, et = spec[:3]
        et = JET_ET_FULL if len(spec) > 3 and spec[3] else et
        sx += et * sums.COS_TABLE[phi % N_PHI]
        sy += et * sums.SIN_TABLE[phi % N_PHI]
    return (-sx) >> 16, (-sy) >> 16


def float_column(x, y):
    """Column of atan2(y, x) in float64 and the distance of the angle to the nearest column boundary."""
    if x == 0 and y == 0:
        return 0, math.inf
    angle = math.atan2(y, x) % (2.0 * math.pi)
    column = int(angle // COLUMN_RAD) % N_PHI
    offset = angle - column * COLUMN_RAD
    return column, min(offset, COLUMN_RAD - offset)


def column_distance(a, b):
    d = abs(a - b) % N_PHI
    return min(d, N_PHI - d)


# RECORD CHECKS BESIDE THE MODEL
class RecordChecks:
    """Checks of every record that do not use the model's event results: format 4, the unused bits of word
    59, MHT_PHI against float64 atan2 of the record's MHT components, and the trijet fields against the
    record's own pair codes summed by the trijet rule and against float64 four-vector sums at the row
    centres."""

    def __init__(self, log, windows=None):
        self.log = log
        self.windows = windows          # trijet window settings of the run, for the count bounds
        self.errors = []
        self.records = 0
        self.phi_checked = 0
        self.phi_near_boundary = 0
        self.triplets = 0
        self.forward_triplets = 0
        self.worst = 0.0
        self.worst_case = None
        self.max_checked = 0
        self.worst_max = 0.0
        self.counts_checked = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def record(self, words, windows=None):
        windows = windows if windows is not None else self.windows
        self.records += 1
        fmt = (words[0] >> 20) & 0xF
        if fmt != 4:
            self.error(f"record format {fmt}, expected 4")
        if len(words) != 60:
            self.error(f"record of {len(words)} words, expected 60")
            return
        max_code, counts, phi, stray = record_topo(words)
        if stray:
            self.error(f"word 59 has bits {stray:#x} outside its fields")
        self._mht(words, phi)
        self._trijets(words, max_code, counts, windows)

    def _mht(self, words, phi):
        x, y = record_mht(words)
        column, margin = float_column(x, y)
        if margin <= BOUNDARY_RAD:
            self.phi_near_boundary += 1
            return
        self.phi_checked += 1
        if phi != column:
            self.error(f"MHT ({x}, {y}): MHT_PHI {phi}, float64 atan2 gives column {column}")

    def _trijets(self, words, max_code, counts, windows):
        jets = record_jets(words)[:TRIJET_JETS]
        pairs = record_pairs(words)
        pair_index = {pq: n for n, pq in enumerate(mass.PAIRS)}
        codes = []
        saturated = False
        floats = []
        for t, (i, j, k) in enumerate(trijet.TRIPLETS):
            trio = [jets[i], jets[j], jets[k]]
            if not all(jet.valid for jet in trio):
                codes.append(None)
                floats.append(None)
                continue
            three = [pairs[pair_index[pq]] for pq in ((i, j), (i, k), (j, k))]
            code = trijet.trijet_code(*[c for _, c in three])
            deta = max(d for d, _ in three)
            codes.append((code, deta, min(jet.et for jet in trio)))
            if any(jet.sat for jet in trio) or code == CODE_SATURATED:
                saturated = True
                floats.append(None)
                continue
            ref = trijet.m2_float_trijet(trio)
            floats.append(ref)
            self.triplets += 1
            self.forward_triplets += int(any(jet.row < 4 or jet.row > 59 for jet in trio))
            err = abs(mass.decode(code) - ref) / ref if ref else (0.0 if code == 0 else math.inf)
            if err > self.worst:
                self.worst = err
                self.worst_case = ([(jet.et, jet.row, jet.phi) for jet in trio], code)
            if err > ACCURACY:
                self.error(f"triplet {(i, j, k)} of jets {[(jet.et, jet.row, jet.phi) for jet in trio]}: code "
                           f"{code:#08x} from the record's pair codes is {err:.3e} from float64 {ref:.6e}")
        valid = [c for c in codes if c is not None]
        want_max = max((c[0] for c in valid), default=0)
        if max_code != want_max:
            self.error(f"largest trijet code {max_code:#08x}, the record's pair codes give {want_max:#08x}")
        if valid and not saturated:
            best = max(f for f in floats if f is not None)
            if best:
                err = abs(mass.decode(max_code) - best) / best
                self.max_checked += 1
                self.worst_max = max(self.worst_max, err)
                if err > ACCURACY:
                    self.error(f"largest trijet code {max_code:#08x} is {err:.3e} from the largest float64 "
                               f"trijet m2 {best:.6e}")
        if windows is None:
            return
        for t, win in enumerate(windows):
            low = high = 0
            for c, f in zip(codes, floats):
                if c is None:
                    continue
                code, deta, et_min = c
                if et_min < win.et_min or deta > win.deta_max:
                    continue
                if f is None:
                    inside = win.m2_low <= code <= win.m2_high
                    low += inside
                    high += inside
                    continue
                low_value = mass.decode(win.m2_low)
                high_value = math.inf if win.m2_high == CODE_SATURATED else mass.decode(win.m2_high)
                sure = low_value <= f * (1 - ACCURACY) and f * (1 + ACCURACY) <= high_value
                maybe = low_value <= f * (1 + ACCURACY) and f * (1 - ACCURACY) <= high_value
                low += sure
                high += maybe
            self.counts_checked += 1
            if not low <= counts[t] <= high:
                self.error(f"trijet window {t}: count {counts[t]}, float64 gives {low} to {high}")

    def report(self, what="records"):
        self.log.info(f"{self.records} {what}: MHT_PHI against float64 atan2 on {self.phi_checked} "
                      f"({self.phi_near_boundary} within 2^-20 rad of a boundary left out)")
        self.log.info(f"trijet m2 from the records' pair codes: {self.triplets} valid unsaturated triplets, "
                      f"{self.forward_triplets} with a forward jet, worst relative error {self.worst:.3e} "
                      f"({self.worst / ACCURACY:.3f} of 2^-11) at (ET, row, phi) x 3, code = {self.worst_case}")
        self.log.info(f"largest trijet code against float64 on {self.max_checked} records, worst {self.worst_max:.3e} "
                      f"({self.worst_max / ACCURACY:.3f} of 2^-11); {self.counts_checked} window counts inside "
                      f"their float64 bounds")

    def check(self, bench, windows=None):
        for _, words in bench.records:
            self.record(words, windows)
        return self.errors


def set_items(s, terms, first=1):
    for item, fields in zip(s.item[first:], terms):
        for name, value in fields.items():
            setattr(item, name, value)


def tower_list(raw, s):
    """Jet list of raw tower words with every lane good, no mask and the reset calibration LUT, for placing
    thresholds before a run."""
    clear = np.zeros((N_ROWS, N_PHI), dtype=bool)
    front, _ = event_front(raw, [towers.GOOD] * N_LANES, clear, clear, s, 0, 0)
    return jet_list(calibrated_jets(front.candidates, s, CalibLut()))


def list_codes(jets, s):
    """Codes of the valid triplets of a jet list."""
    result = trijet.trijets(jets, mass.pair_masses(jets, s), s)
    return [c for c, v in zip(result.codes, result.valid) if v]


# RANDOM ISOLATED JETS AND A MENU ON THEM
FORWARD_ROWS = (0, 1, 2, 3, 60, 61, 62, 63)


def random_jets(rng, count, sat_share=0.03, forward_share=0.25):
    """Single-tower jets at least 8 rows or columns apart, so that no window or pile-up strip of one
    reaches another and every jet keeps the ET of its tower."""
    placed = []
    for _ in range(400):
        if len(placed) == count:
            break
        row = int(rng.choice(FORWARD_ROWS)) if rng.random() < forward_share else int(rng.integers(0, N_ROWS))
        phi = int(rng.integers(0, N_PHI))
        if any(abs(row - r) < 8 and column_distance(phi, p) < 8 for r, p, *_ in placed):
            continue
        et = int(rng.integers(20, towers.ET_FULL))
        if rng.random() < sat_share:
            placed.append((row, phi, 1023, True))
        else:
            placed.append((row, phi, et))
    return placed


def list_jets(pattern):
    jets = [Jet(1, s, r, p, e) for r, p, e, s in planned(pattern)]
    return jets + [EMPTY] * (12 - len(jets))


class Design:
    """The quantities of the menu terms of one planned event, by the rules of the specification, used to
    place thresholds where the terms change. The run is checked against the model."""

    def __init__(self, pattern, s):
        self.jets = list_jets(pattern)
        x, y = mht_components(pattern)
        self.mht2 = x * x + y * y
        self.mht_phi = sums.mht_phi(x, y)
        masses = mass.pair_masses(self.jets, s)
        self.pair_codes = [masses.code[p] for p, (i, j) in enumerate(mass.PAIRS)
                           if self.jets[i].valid and self.jets[j].valid]
        self.win_count = masses.win_count
        self.trijets = trijet.trijets(self.jets, masses, s)
        self.jet_counts = [sum(1 for j in self.jets if j.valid and j.et >= c.et and c.eta_min <= j.row <= c.eta_max)
                           for c in s.jet_cond]
        self.ht = sum(j.et for j in self.jets if j.valid)
        self.jet_mht = []
        for c in s.jet_mht_cond:
            lead = min(c.lead, 12)
            self.jet_mht.append(sum(1 for j in self.jets[:lead] if j.valid and j.et >= c.et
                                    and c.eta_min <= j.row <= c.eta_max
                                    and c.dphi_low <= column_distance(j.phi, self.mht_phi) <= c.dphi_high))

    def item(self, item, s):
        terms = []
        if item.use_jet:
            terms.append(self.jet_counts[item.jet_sel] >= item.jet_min)
        if item.use_ht:
            terms.append(self.ht >= s.ht_threshold[item.ht_sel])
        if item.use_mht:
            terms.append(self.mht2 >= s.mht2_threshold[item.mht_sel])
        if item.use_mass:
            terms.append(self.win_count[item.win_sel] >= item.win_min)
        if item.use_veto:
            terms.append(True)
        if item.use_trijet:
            terms.append(self.trijets.win_count[item.trijet_sel] >= item.trijet_min)
        if item.use_jet_mht:
            cond = s.jet_mht_cond[item.jet_mht_sel]
            count = self.jet_mht[item.jet_mht_sel]
            passes = self.mht2 >= s.mht2_threshold[cond.mht_sel]
            terms.append(passes and (count <= item.jet_mht_count if item.jet_mht_at_most
                                     else count >= item.jet_mht_count))
        return bool(terms) and all(terms)


def median(values):
    values = sorted(values)
    return values[len(values) // 2]


def topo_settings(rng, patterns):
    """Trijet windows, jet-MHT conditions and MHT thresholds placed at the medians of the planned events,
    and items that use each new term alone and with the older terms."""
    s = always_settings()
    base = [Design(p, s) for p in patterns]
    codes = sorted(c for d in base for c, v in zip(d.trijets.codes, d.trijets.valid) if v and c < CODE_SATURATED)
    mht2 = sorted(d.mht2 for d in base)
    s.mht2_threshold[:4] = [0, median(mht2), mht2[len(mht2) // 4], 1]
    s.ht_threshold[0] = median([d.ht for d in base])
    s.jet_cond[0].et = 300
    s.window[0].m2_low = median([c for d in base for c in d.pair_codes if c < CODE_SATURATED] or [1])
    s.trijet_window[0].m2_low = codes[len(codes) // 3] if codes else 0
    s.trijet_window[1].m2_low, s.trijet_window[1].m2_high = (codes[len(codes) // 4], codes[3 * len(codes) // 4]) \
        if codes else (0, CODE_SATURATED)
    s.trijet_window[2].et_min = 150
    s.trijet_window[3].deta_max = 30
    for c, cond in enumerate(s.jet_mht_cond):
        cond.mht_sel = c
        cond.lead = (12, 4, 15, 6)[c]
        cond.dphi_low, cond.dphi_high = ((0, 8), (0, 4), (20, 36), (5, 30))[c]
        cond.et = (0, 100, 50, 0)[c]
        cond.eta_min, cond.eta_max = ((0, 63), (4, 59), (0, 63), (0, 40))[c]
    design = [Design(p, s) for p in patterns]
    s.item[0].use_veto = 0
    terms = [
        # the new terms alone
        dict(use_trijet=1, trijet_sel=0, trijet_min=median([d.trijets.win_count[0] for d in design])),
        dict(use_trijet=1, trijet_sel=1, trijet_min=1),
        dict(use_jet_mht=1, jet_mht_sel=0, jet_mht_count=1),
        dict(use_jet_mht=1, jet_mht_sel=1, jet_mht_count=0, jet_mht_at_most=1),
        dict(use_jet_mht=1, jet_mht_sel=2, jet_mht_count=2, jet_mht_at_most=1),
        dict(use_jet_mht=1, jet_mht_sel=3, jet_mht_count=2),
        # with the older terms
        dict(use_trijet=1, trijet_sel=2, trijet_min=1, use_jet=1, jet_sel=0, jet_min=2),
        dict(use_trijet=1, trijet_sel=3, trijet_min=1, use_mass=1, win_sel=0, win_min=1),
        dict(use_trijet=1, trijet_sel=0, trijet_min=1, use_ht=1, ht_sel=0),
        dict(use_jet_mht=1, jet_mht_sel=0, jet_mht_count=0, jet_mht_at_most=1, use_mht=1, mht_sel=1),
        dict(use_jet_mht=1, jet_mht_sel=3, jet_mht_count=1, use_jet=1, jet_sel=0, jet_min=1),
        dict(use_trijet=1, trijet_sel=1, trijet_min=1, use_jet_mht=1, jet_mht_sel=0, jet_mht_count=1),
        dict(use_trijet=1, trijet_sel=0, trijet_min=1, use_jet_mht=1, jet_mht_sel=1, jet_mht_count=0,
             jet_mht_at_most=1, use_ht=1, ht_sel=0, use_veto=1, veto_mask=0),
        # fields of the new terms set with the terms off change nothing
        dict(use_jet=1, jet_sel=0, jet_min=1, trijet_sel=3, trijet_min=31, jet_mht_sel=2, jet_mht_count=15,
             jet_mht_at_most=1),
        dict(trijet_sel=1, trijet_min=0, jet_mht_sel=1, jet_mht_count=0, jet_mht_at_most=1),
        # prescaled and masked
        dict(use_trijet=1, trijet_sel=1, trijet_min=1, prescale=2 * 256 + 128),
        dict(use_jet_mht=1, jet_mht_sel=0, jet_mht_count=1),
    ]
    set_items(s, terms)
    s.item_mask = 1 << 17
    return s, design


ALONE = range(1, 7)
COMBINED = range(7, 14)
TRIJET_ALONE = (1, 2)
JET_MHT_ALONE = (3, 4, 5, 6)
