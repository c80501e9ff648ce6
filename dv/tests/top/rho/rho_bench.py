import numpy as np

import vytb  # noqa: F401
from forward.forward_bench import Towers, always_settings, by_sender, require
from vymodel import clusters, jets, regs, towers
from vymodel.clusters import EG, TAU, IsoTables, find_candidates_settings
from vymodel.front import event_front
from vymodel.geometry import N_LANES, N_PHI, N_ROWS
from vymodel.settings import ClusCond
from vytb.clock import cycle
from vytb.scenario import Scenario
from vytb.top import ALL_LANES, LaneFrame

KIND_NAMES = {EG: "e/gamma", TAU: "tau"}
ROW_COUNTED_FIRST = 4
ROW_COUNTED_LAST = 59
LANE_TOWERS = 112
RHO_FRAC_W = 12
AREA_FRAC_W = 6
RHO_ONE = 1 << RHO_FRAC_W
AREA_ONE = 1 << AREA_FRAC_W
AREA_MAX = 0xFFFF
CAP_MAX = 15
ET_FIELD = 0x3FF
ET_FULL = 1023
SAT_BIT = 1 << 14
THRESHOLD_MAX = 0xFFFF

# RECORD WORDS 0 AND 9
REC_FORMAT = 4
RHO_WORD = 9
RHO_LSB = 32
RHO_MASK = 0xFFFF
GOOD_LSB = 48
GOOD_MASK = 0x3F
MHT_Y_MASK = (1 << 21) - 1
WORD9_USED = MHT_Y_MASK | (RHO_MASK << RHO_LSB) | (GOOD_MASK << GOOD_LSB)


def record_tag(words):
    return (words[0] >> 44) & 0xFFF, (words[0] >> 28) & 0xFFFF


def record_rho(words):
    """(RHO, G, bits of word 9 outside its fields)."""
    word = words[RHO_WORD]
    return (word >> RHO_LSB) & RHO_MASK, (word >> GOOD_LSB) & GOOD_MASK, word & ~WORD9_USED


# RHO BY THE SPECIFICATION
# Written from the statistic of the specification with a plain divide, apart
# from the model's reciprocal form, so that the two check each other.
def counted_e(raw):
    """ET of every raw word as the estimator counts it."""
    raw = np.asarray(raw, dtype=np.int64) & 0xFFFF
    ones = np.zeros(raw.shape, dtype=np.int64)
    for bit in range(16):
        ones += (raw >> bit) & 1
    odd = (ones & 1).astype(bool)
    return np.where(odd, 0, np.where(raw & SAT_BIT, ET_FULL, raw & ET_FIELD))


def spec_rho(raw, verdicts, cap):
    """(RHO in 4.12, G) of raw words (64, 72) under the lane verdicts."""
    good = [v == towers.GOOD for v in verdicts]
    count = sum(good)
    if count == 0:
        return 0, 0
    e = counted_e(raw)[ROW_COUNTED_FIRST:ROW_COUNTED_LAST + 1]
    columns = np.array([good[phi // 2] for phi in range(N_PHI)])
    total = int(e[:, columns][e[:, columns] <= cap].sum())
    return (RHO_ONE * total) // (LANE_TOWERS * count), count


def term(rho, area):
    return (rho * area) >> (RHO_FRAC_W + AREA_FRAC_W)


def area_for(rho, wanted):
    """Smallest area whose term at rho is wanted."""
    for area in range(AREA_MAX + 1):
        if term(rho, area) == wanted:
            return area
    raise AssertionError(f"no area gives term {wanted} at RHO {rho / RHO_ONE:.4f}")


def lane_verdicts(bad=(), disabled=()):
    out = [towers.GOOD] * N_LANES
    for lane in bad:
        out[lane] = towers.CRC
    for lane in disabled:
        out[lane] = towers.DISABLED
    return out


def enable_mask(disabled=()):
    return ALL_LANES & ~sum(1 << lane for lane in disabled)


# STIMULUS
def noise(rng, low, high):
    """ET of every tower drawn from low to high."""
    return rng.integers(low, high + 1, size=(N_ROWS, N_PHI)).astype(np.int64)


def towers_from(et, sat=None):
    t = Towers()
    t.et = np.asarray(et, dtype=np.int64).copy()
    if sat is not None:
        t.sat = np.asarray(sat, dtype=np.int64).copy()
    return t


def clear_window(t, row, phi, half=4):
    for dr in range(-half, half + 1):
        if 0 <= row + dr < N_ROWS:
            for dp in range(-half, half + 1):
                t.et[row + dr, (phi + dp) % N_PHI] = 0
                t.sat[row + dr, (phi + dp) % N_PHI] = 0


def row_areas(rng, low, high):
    """A distinct area for every row, in whole units from low to high plus a fraction."""
    units = rng.choice(np.arange(low, high + 1), size=N_ROWS, replace=high - low + 1 < N_ROWS)
    return [int(u) * AREA_ONE + int(rng.integers(0, AREA_ONE)) for u in units]


# SETTINGS
def rho_settings(cap=10, pu_mode=1):
    """Jets and both candidate kinds drive items, and every item that fires is accepted."""
    s = always_settings()
    s.seed_threshold = 30
    s.rho_cap = cap
    s.pu_mode = pu_mode
    s.eg_seed_threshold = 100
    s.tau_seed_threshold = 100
    s.eg_cond[0] = ClusCond(et=1, iso=1)
    s.eg_cond[1] = ClusCond(et=1)
    s.eg_cond[2] = ClusCond(et=1, eta_min=4, eta_max=4, iso=1)
    s.eg_cond[3] = ClusCond(et=1, eta_min=59, eta_max=59, iso=1)
    s.tau_cond[0] = ClusCond(et=1, iso=1)
    s.tau_cond[1] = ClusCond(et=1)
    s.tau_cond[2] = ClusCond(et=1, eta_min=4, eta_max=4, iso=1)
    s.tau_cond[3] = ClusCond(et=1, eta_min=59, eta_max=59, iso=1)
    s.jet_cond[0].et = 100
    s.jet_cond[1].et = 400
    s.ht_threshold[0] = 3000
    terms = [
        dict(use_eg=1, eg_sel=0, eg_min=1),
        dict(use_eg=1, eg_sel=0, eg_min=2),
        dict(use_tau=1, tau_sel=0, tau_min=1),
        dict(use_tau=1, tau_sel=0, tau_min=2),
        dict(use_eg=1, eg_sel=2, eg_min=1),
        dict(use_eg=1, eg_sel=3, eg_min=1),
        dict(use_tau=1, tau_sel=2, tau_min=1),
        dict(use_tau=1, tau_sel=3, tau_min=1),
        dict(use_jet=1, jet_sel=0, jet_min=2),
        dict(use_jet=1, jet_sel=1, jet_min=1),
        dict(use_ht=1, ht_sel=0),
        dict(use_jet=1, jet_sel=0, jet_min=1, use_tau=1, tau_sel=0, tau_min=1),
    ]
    for item, fields in zip(s.item[1:], terms):
        for name, value in fields.items():
            setattr(item, name, value)
    return s


# MODEL PREVIEW FOR PLACING THRESHOLDS AND AREAS
def preview(raw, verdicts, settings, iso=None):
    """The model's front and candidates of planned words, no mask, full or given tables."""
    clear = np.zeros((N_ROWS, N_PHI), dtype=bool)
    front, cond = event_front(np.asarray(raw), verdicts, clear, clear, settings, 0, 0)
    tables = iso or IsoTables()
    found = find_candidates_settings(cond.et, cond.sat, cond.em, settings, tables.eg, tables.tau, front.rho)
    return front, found


def preview_jets(front, settings):
    return jets.find_jets_settings(front.cond.et, front.cond.sat, settings, front.rho)


def candidate_at(found, kind, row, phi):
    listed = found.eg_candidates if kind == EG else found.tau_candidates
    match = [c for c in listed if (c.row, c.phi) == (row, phi % N_PHI)]
    assert match, f"no {KIND_NAMES[kind]} candidate at ({row}, {phi}) in the model"
    return match[0]


def listed_at(exp, kind, row, phi):
    clus = exp.result.clusters
    entries = clus.eg_list if kind == EG else clus.tau_list
    match = [c for c in entries if c is not None and (c.row, c.phi) == (row, phi % N_PHI)]
    return match[0] if match else None


def iso_entry(settings, kind, row, et_field):
    return kind, settings.calib_bin[row], clusters.iso_et_bin(et_field)


# RUNS
class RhoRuns:
    """Runs from reset, each with its settings, lane enables and isolation thresholds."""

    def __init__(self, dut, backpressure=0.1, budget=200000):
        self.sc = Scenario(dut, backpressure=backpressure, budget=budget)
        self.started = False

    async def run(self, settings, towers_of, n_events, lane_frame=None, enable=ALL_LANES, iso=(), manual=(),
                  run_phase=40, **check):
        sc = self.sc
        if self.started:
            sc.tb.clear()
            sc.n_sent = 0
        self.started = True
        await sc.start(settings, enable=enable)
        for kind, eta_bin, et_bin, value in iso:
            await sc.tb.write_iso(kind, eta_bin, et_bin, value)
        words = {}
        for row, phi in manual:
            key = regs.mask_addr(row, phi // 32)
            words[key] = words.get(key, 0) | 1 << (phi % 32)
        for addr, bits in sorted(words.items()):
            await sc.tb.write(addr, bits)
        if manual:
            def prepare(model):
                for row, phi in manual:
                    model.manual[row, phi] = True
            check["prepare_model"] = prepare
        # the writes above take longer than the margin that start() leaves
        sc.base = cycle() + 30
        sc.send(n_events, lane_frame or (lambda k, lane: LaneFrame()), towers_of=towers_of)
        await sc.run_at(0, run_phase)
        result = await sc.finish(**check)
        result.n_sent = n_events
        return result


# RECORD CHECKS BESIDE THE MODEL
class RhoChecks:
    """Format 4, the unused bits of word 9, and RHO and G of every record against a plain divide over the
    words the lanes sent, under the model's verdicts and the cap of the event's settings set."""

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.records = 0
        self.values = set()
        self.by_sender = {}       # sender event -> (RHO, G) of its record

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def check(self, tb, result):
        sent = {bcid: (k, raw) for k, (_, bcid, raw) in tb.events.items()}
        expected = {(exp.bcid, exp.front.event_num): exp for exp in result.expected}
        for _, words in tb.records:
            self.records += 1
            fmt = (words[0] >> 20) & 0xF
            if fmt != REC_FORMAT:
                self.error(f"record format {fmt}, expected {REC_FORMAT}")
            rho, good, stray = record_rho(words)
            if stray:
                self.error(f"word 9 has bits {stray:#x} outside MHT_Y, RHO and G")
            tag = record_tag(words)
            exp = expected.get(tag)
            if exp is None:
                self.error(f"record with crossing ID {tag[0]} and event {tag[1]} has no modelled event")
                continue
            k, raw = sent.get(tag[0], (None, np.zeros((N_ROWS, N_PHI), dtype=np.int64)))
            want = spec_rho(raw, exp.verdicts, exp.settings.rho_cap)
            if (rho, good) != want:
                self.error(f"crossing ID {tag[0]}: RHO {rho:#06x} G {good} in word 9, the plain divide gives "
                           f"RHO {want[0]:#06x} G {want[1]} (cap {exp.settings.rho_cap})")
            self.values.add((rho, good))
            if k is not None:
                self.by_sender[k] = (rho, good)
        return self.errors

    def report(self):
        shown = sorted(self.values)[:8]
        self.log.info(f"{self.records} records: format 4 and word 9 checked, {len(self.values)} distinct (RHO, G) "
                      f"such as {[(f'{r / RHO_ONE:.4f}', g) for r, g in shown]}")


def checked(dut, tb, result):
    checks = RhoChecks(dut._log)
    errors = checks.check(tb, result)
    checks.report()
    assert not errors, errors[:5]
    return checks


def events(result):
    """Expected events by sender index."""
    return by_sender(result)


def require_levels(exps, split, what):
    """RHO of the events of one kind all below those of the other."""
    low = [exp.front.rho for k, exp in exps.items() if not split(k)]
    high = [exp.front.rho for k, exp in exps.items() if split(k)]
    require(low and high and max(low) < min(high), f"{what}: RHO {sorted(set(low))} against {sorted(set(high))}")
    return sorted(set(low)), sorted(set(high))
