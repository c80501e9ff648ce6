from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import vytb  # noqa: F401
from clusters.isorace import IsoRace
from vymodel import clusters, frames, regs, towers
from vymodel.clusters import EG, TAU, IsoTables, iso_et_bin
from vymodel.mass import m2_code
from vymodel.settings import ClusCond, Settings
from vytb.clock import cycle
from vytb.scenario import LONG, Scenario, seed, spread_skews
from vytb.top import (EVENT_CLKS, LATENCY_AT_LOCK, N_LANES, N_PHI, N_ROWS, PHASE_DECISION, PHASE_TRAILER, RELEASE_ROW0,
                      LaneFrame, assert_clean, check_counters, check_run, commit_bank_options, wait_decisions)

# Candidates are seeded in the central rows alone. The cluster maps below place
# their seeds there and use the forward rows as neighbours and in the sums.
CENTRAL_FIRST = 4
CENTRAL_LAST = N_ROWS - 5
ET_FIELD_FULL = clusters.ET_FULL
KIND_NAMES = {EG: "e/gamma", TAU: "tau"}


# STIMULUS
class TowerMap:
    """Raw tower words of one event, placed tower by tower."""

    def __init__(self):
        self.et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
        self.had = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
        self.fine = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
        self.sat = np.zeros((N_ROWS, N_PHI), dtype=np.int64)

    def put(self, row, phi, et, had=0, fine=0, sat=False):
        phi %= N_PHI
        self.et[row, phi] = et
        self.had[row, phi] = had
        self.fine[row, phi] = fine
        self.sat[row, phi] = int(sat)
        return self

    def add(self, points):
        for (row, phi), et in points.items():
            self.put(row, phi, et)
        return self

    def words(self):
        words = self.et | (self.had << 10) | (self.fine << 13) | (self.sat << 14)
        return frames.fix_parity(words)


def preview(raw, settings):
    """The model's candidates of an event with every lane good and full tables, for placing
    thresholds."""
    none = np.zeros((N_ROWS, N_PHI), dtype=bool)
    cond = towers.condition_settings(raw, [towers.GOOD] * N_LANES, none, none, settings)
    tables = IsoTables()
    return clusters.find_candidates(cond.et, cond.sat, cond.em, settings.calib_bin, settings.eg_seed_threshold,
                                    settings.tau_seed_threshold, tables.eg, tables.tau)


def candidate_at(found, kind, row, phi):
    listed = found.eg_candidates if kind == EG else found.tau_candidates
    match = [c for c in listed if (c.row, c.phi) == (row, phi % N_PHI)]
    assert match, f"no {KIND_NAMES[kind]} candidate at ({row}, {phi}) in the model"
    return match[0]


def listed(exp, kind):
    clus = exp.result.clusters
    return [c for c in (clus.eg_list if kind == EG else clus.tau_list) if c is not None]


def listed_at(exp, kind, row, phi):
    match = [c for c in listed(exp, kind) if (c.row, c.phi) == (row, phi % N_PHI)]
    return match[0] if match else None


# SETTINGS
def candidate_menu(s=None):
    """Conditions and items that turn the candidates of an event into its fired items."""
    s = s or Settings.default()
    s.eg_seed_threshold = 8
    s.tau_seed_threshold = 8
    s.cost_base = 100
    s.cost_per_tower = 0
    for bucket in s.bucket:
        bucket.credit = 20000
        bucket.depth = 60000
    s.eg_cond = [ClusCond(et=1), ClusCond(et=1, iso=1), ClusCond(et=ET_FIELD_FULL),
                 ClusCond(et=300, eta_min=4, eta_max=31), ClusCond(et=300, eta_min=32, eta_max=59, iso=1),
                 ClusCond(et=1000), ClusCond(et=100, eta_min=14, eta_max=24, iso=1),
                 ClusCond(et=2000, iso=1)]
    s.tau_cond = [ClusCond(et=1), ClusCond(et=1, iso=1), ClusCond(et=ET_FIELD_FULL),
                  ClusCond(et=500, eta_min=4, eta_max=31, iso=1), ClusCond(et=500, eta_min=32, eta_max=59),
                  ClusCond(et=2000), ClusCond(et=200, eta_min=34, eta_max=44, iso=1),
                  ClusCond(et=9000, iso=1)]
    s.jet_cond[0].et = 50
    s.ht_threshold[0] = 500
    s.mht2_threshold[0] = 1 << 16
    s.window[0].m2_low = m2_code(50, 50, 5, 0)
    terms = [
        dict(use_eg=1, eg_sel=0, eg_min=1),
        dict(use_eg=1, eg_sel=1, eg_min=1),
        dict(use_eg=1, eg_sel=1, eg_min=3),
        dict(use_tau=1, tau_sel=1, tau_min=1),
        dict(use_tau=1, tau_sel=0, tau_min=4),
        dict(use_eg=1, eg_sel=2, eg_min=1),
        dict(use_tau=1, tau_sel=2, tau_min=1),
        dict(use_eg=1, eg_sel=4, eg_min=1, use_tau=1, tau_sel=4, tau_min=1),
        dict(use_eg=1, eg_sel=6, eg_min=1, use_jet=1, jet_sel=0, jet_min=1),
        dict(use_tau=1, tau_sel=7, tau_min=1, use_ht=1, ht_sel=0),
        dict(use_eg=1, eg_sel=3, eg_min=2, use_mass=1, win_sel=0, win_min=1),
        dict(use_tau=1, tau_sel=5, tau_min=1, use_mht=1, mht_sel=0),
        dict(use_eg=1, eg_sel=1, eg_min=12),
        dict(use_eg=1, eg_sel=7, eg_min=0),
        dict(use_tau=1, tau_sel=3, tau_min=2, prescale=2 * 256 + 128),
        dict(use_eg=1, eg_sel=5, eg_min=1, use_veto=1, veto_mask=towers.QF_LANE_ERROR),
        dict(use_tau=1, tau_sel=6, tau_min=1, use_eg=1, eg_sel=1, eg_min=2),
        dict(use_tau=1, tau_sel=1, tau_min=12),
    ]
    for item, fields in zip(s.item, terms):
        for name, value in fields.items():
            setattr(item, name, value)
    return s


def random_cluster_settings(rng):
    """Random seed thresholds, em rule, conditions and items that mix candidate terms with jets,
    HT, MHT and mass windows."""
    s = candidate_menu()
    s.seed_threshold = int(rng.integers(1, 60))
    s.zs_threshold = int(rng.integers(0, 40))
    s.eg_seed_threshold = int(rng.integers(0, 120))
    s.tau_seed_threshold = int(rng.integers(0, 120))
    s.eg_had_frac_max = int(rng.integers(0, 8))
    s.eg_fg_veto = int(rng.integers(0, 2))
    s.calib_bin = sorted(int(x) for x in rng.integers(0, 16, size=N_ROWS))
    # scales from 1.0 up keep every tower above zero and clamp some at 1,022 unsaturated
    s.eta_scale = [int(x) for x in rng.integers(256, 700, size=N_ROWS)]
    for conds, top in ((s.eg_cond, 2046), (s.tau_cond, 9207)):
        for c in conds:
            low = int(rng.integers(0, 50))
            c.et = int(rng.choice([int(rng.integers(0, top)), ET_FIELD_FULL, int(rng.integers(0, 400))]))
            c.eta_min = low
            c.eta_max = int(rng.integers(low, N_ROWS))
            c.iso = int(rng.integers(0, 2))
    s.jet_cond[0].et = int(rng.integers(20, 300))
    s.jet_cond[1].et = int(rng.integers(100, 3000))
    s.ht_threshold[0] = int(rng.integers(100, 20000))
    s.ht_threshold[1] = int(rng.integers(1000, 100000))
    s.mht2_threshold[0] = int(rng.integers(1, 1 << 30))
    s.window[0].m2_low = m2_code(50, 50, 5, 0)
    s.window[1].m2_low = m2_code(300, 300, 10, 10)
    s.window[1].deta_high = 30
    for item in s.item:
        item.use_eg = int(rng.random() < 0.6)
        item.eg_sel = int(rng.integers(0, 8))
        item.eg_min = int(rng.integers(0, 5))
        item.use_tau = int(rng.random() < 0.6)
        item.tau_sel = int(rng.integers(0, 8))
        item.tau_min = int(rng.integers(0, 5))
        item.use_jet = int(rng.random() < 0.3)
        item.jet_sel = int(rng.integers(0, 2))
        item.jet_min = int(rng.integers(1, 3))
        item.use_ht = int(rng.random() < 0.2)
        item.ht_sel = int(rng.integers(0, 2))
        item.use_mht = int(rng.random() < 0.15)
        item.mht_sel = 0
        item.use_mass = int(rng.random() < 0.2)
        item.win_sel = int(rng.integers(0, 2))
        item.win_min = int(rng.integers(1, 3))
        item.prescale = int(rng.choice([256, 256, 384, 1000]))
    s.rule[0].enable = 1
    s.rule[0].max_accepts = 3
    s.rule[0].window = 5
    return s


def full_occupancy_towers(rng, n_clusters=None):
    """Towers above zero on every lane, narrow and wide showers on top, random fraction codes
    and fine-grain bits."""
    et = rng.integers(1, 12, size=(N_ROWS, N_PHI))
    for _ in range(int(rng.integers(4, 20)) if n_clusters is None else n_clusters):
        row, phi = int(rng.integers(0, N_ROWS)), int(rng.integers(0, N_PHI))
        peak = int(rng.integers(20, 1024))
        width = rng.uniform(0.3, 2.0)
        for dr in range(-4, 5):
            for dp in range(-4, 5):
                if 0 <= row + dr < N_ROWS:
                    et[row + dr, (phi + dp) % N_PHI] += int(peak * np.exp(-(dr * dr + dp * dp) / (2 * width ** 2)))
    et = np.minimum(et, 1023)
    had = rng.integers(0, 8, size=et.shape)
    fine = (rng.random(et.shape) < 0.2).astype(np.int64)
    sat = (rng.random(et.shape) < 0.0015).astype(np.int64)
    return frames.fix_parity(et | (had << 10) | (fine << 13) | (sat << 14))


# PLANS
# A plan holds the stimulus and settings of one directed run, so that the same
# run can be built for the simulator and checked against the model alone.
@dataclass
class Plan:
    settings: list                # sets in commit order, the first before RUN
    towers_of: object             # event index -> raw tower words
    n_events: int
    iso: list = field(default_factory=list)       # (kind, eta bin, ET bin, threshold) before RUN
    lane_error: object = None     # (event index, lane) -> frame error or None
    manual: list = field(default_factory=list)    # (row, phi) masked over APB before RUN
    per_set: int = 2              # events between two commits
    run_phase: int = 30

    def prepare(self, model):
        for row, phi in self.manual:
            model.manual[row, phi] = True


class ClusterRun:
    """One locked run of a plan, checked whole against the model."""

    def __init__(self, dut, n_events, backpressure=0.1, budget=None):
        self.dut = dut
        self.n_events = n_events
        self.sc = Scenario(dut, backpressure=backpressure, budget=budget or 6000 + EVENT_CLKS * (n_events + 20))
        self.tb = self.sc.tb
        self.commits = []

    async def start(self, settings, iso=(), manual=()):
        """Reset, settings, manual masks and isolation thresholds, all before RUN."""
        await self.sc.start(settings)
        self.commits = [(0, settings.copy())]
        words = {}
        for row, phi in manual:
            key = regs.mask_addr(row, phi // 32)
            words[key] = words.get(key, 0) | 1 << (phi % 32)
        for addr, bits in words.items():
            await self.tb.write(addr, bits)
        for kind, eta_bin, et_bin, value in iso:
            await self.tb.write_iso(kind, eta_bin, et_bin, value)
        # the frames are scheduled from here, after the writes
        self.sc.base = cycle() + 30

    def send(self, towers_of, lane_error=None):
        skews = spread_skews(self.sc.rng)
        error = lane_error or (lambda k, lane: None)
        self.sc.send(self.n_events, lambda k, lane: LaneFrame(skew=skews[lane], error=error(k, lane)),
                     towers_of=towers_of)

    async def run(self, phase=30):
        await self.sc.run_at(0, phase)

    async def first_phase0(self):
        dec = await wait_decisions(self.tb, 1)
        return dec.cycle - PHASE_DECISION

    async def commit_between_releases(self, phase0, settings, offset=30):
        """Commit a new set so that the copy falls `offset` clocks after a release start."""
        tb = self.tb
        for addr, value in regs.settings_writes(settings, tb.settings):
            await tb.write(addr, value)
        k = (cycle() - phase0) // EVENT_CLKS + 1
        await tb.wait_cycle(phase0 + EVENT_CLKS * k + RELEASE_ROW0 + offset - 6)
        done = await tb.write(regs.COMMIT, 1)
        tb.settings = settings.copy()
        self.commits.append((done, settings.copy()))
        return done

    async def finish(self, counters=False, **check_args):
        tb = self.tb
        await tb.drain()
        if len(self.commits) > 1 and "settings_options" not in check_args:
            phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
            check_args["settings_options"], _ = commit_bank_options(self.commits, phase0s)
        result = check_run(tb, **check_args)
        if counters and not result.errors:
            result.errors += await check_counters(tb, result)
        assert_clean(self.dut, result)
        assert not any(result.dropped), f"{sum(result.dropped)} records dropped, so their words went unchecked"
        assert len(tb.records) == len(result.expected) > 0
        self.dut._log.info(f"{len(result.expected)} decisions and records match the model")
        return result


async def run_plan(dut, plan, **finish_args):
    """Run a plan: commits every per_set events after the first decision when it has several sets."""
    run = ClusterRun(dut, plan.n_events)
    await run.start(plan.settings[0], plan.iso, plan.manual)
    run.send(plan.towers_of, plan.lane_error)
    await run.run(plan.run_phase)
    if len(plan.settings) > 1:
        phase0 = await run.first_phase0()
        for settings in plan.settings[1:]:
            await run.commit_between_releases(phase0, settings)
            await ClockCycles(dut.clk_i, (plan.per_set - 1) * EVENT_CLKS)
    if plan.manual:
        finish_args.setdefault("prepare_model", plan.prepare)
    return run, await run.finish(**finish_args)


def sent_towers(tb, bcid):
    """Raw tower words that the lanes sent for the event with this crossing ID."""
    match = [raw for _, sent_bcid, raw in tb.events.values() if sent_bcid == bcid]
    assert len(match) == 1, f"{len(match)} sent events with crossing ID {bcid}"
    return np.asarray(match[0], dtype=np.int64)


def sent_expected(result, bench):
    """The decided events whose frames the lanes sent. A run ends with events decided after the
    lanes stopped, every lane late and no tower left."""
    sent = {bcid for _, bcid, _ in bench.events.values()}
    return [exp for exp in result.expected if exp.bcid in sent]


def found_counts(result):
    return [(exp.result.clusters.eg_found, exp.result.clusters.tau_found) for exp in result.expected]


def thresholds_at(raw, settings, placed):
    """Isolation writes that put the threshold of each (kind, row, phi) candidate at its sum plus
    delta, from the model's candidates of the event."""
    found = preview(raw, settings)
    iso = []
    for kind, row, phi, delta in placed:
        c = candidate_at(found, kind, row, phi)
        iso.append((kind, settings.calib_bin[row], iso_et_bin(c.et), c.iso_sum + delta))
    assert len({entry[:3] for entry in iso}) == len(iso), "two candidates share a threshold entry"
    return iso


# ISOLATION AT THE THRESHOLD
# Each cluster sits in its own eta bin, and its threshold is the model's
# isolation sum plus delta. The second map adds one to a tower inside both
# windows of every cluster, so that each threshold is met at the sum and one
# below it.
ISO_CLUSTERS = [(5, 10, 0), (12, 50, -1), (19, 30, 1), (26, 10, 0), (33, 50, -1), (40, 30, 0), (47, 10, -1)]


def iso_cluster(towers_map, row, phi, extra=0):
    """Seed 300 with its edges, towers inside the 5x5, and energy just outside it."""
    towers_map.add({(row, phi): 300, (row, phi + 1): 120, (row + 1, phi): 90, (row - 1, phi): 60,
                    (row, phi - 1): 50})
    towers_map.add({(row - 2, phi - 2): 40 + extra, (row + 2, phi + 1): 35, (row + 1, phi - 2): 25,
                    (row - 2, phi + 2): 20})
    towers_map.add({(row + 3, phi): 200, (row, phi - 3): 150, (row - 4, phi + 4): 100})


def isolation_plan():
    s = candidate_menu()
    s.eg_seed_threshold = 210
    s.tau_seed_threshold = 210
    maps = []
    for extra in (0, 1):
        towers_map = TowerMap()
        for row, phi, _ in ISO_CLUSTERS:
            iso_cluster(towers_map, row, phi, extra)
        maps.append(towers_map.words())
    iso = thresholds_at(maps[0], s, [(kind, row, phi, delta) for row, phi, delta in ISO_CLUSTERS
                                     for kind in (EG, TAU)])
    return Plan([s], lambda k: maps[k % 2], 16, iso)


def isolation_verify(plan, result, bench):
    thresholds = {(kind, eta_bin, et_bin): value for kind, eta_bin, et_bin, value in plan.iso}
    seen = set()
    for exp in sent_expected(result, bench):
        for row, phi, _ in ISO_CLUSTERS:
            for kind in (EG, TAU):
                c = listed_at(exp, kind, row, phi)
                assert c is not None, f"{KIND_NAMES[kind]} cluster at ({row}, {phi}) not listed"
                threshold = thresholds[(kind, exp.settings.calib_bin[row], iso_et_bin(c.et))]
                if c.iso_sum in (threshold, threshold + 1):
                    seen.add((kind, c.iso_sum - threshold, c.iso))
    assert {(kind, 0, 1) for kind in (EG, TAU)} | {(kind, 1, 0) for kind in (EG, TAU)} <= seen, sorted(seen)
    return f"(kind, sum - threshold, isolated) seen: {sorted(seen)}"


@cocotb.test()
async def test_isolation_at_threshold(dut):
    """An isolated electron at its threshold and one just failing it, with energy just outside the
    5x5 that counts for the tau only: every candidate's flag as the model gives it."""
    plan = isolation_plan()
    run, result = await run_plan(dut, plan)
    dut._log.info(isolation_verify(plan, result, run.tb))


# ELECTROMAGNETIC BIT (DR14)
EM_ROWS = [4, 11, 18, 25, 32, 39, 46, 53]      # fraction code 0 to 7
EM_PHIS = (8, 44)                               # seeds with the fine-grain bit clear, set
EM_SETS = [(7, 0), (3, 1), (3, 0), (0, 1), (6, 1), (1, 0), (7, 1)]   # (EG_HAD_FRAC_MAX, EG_FG_VETO)


def em_map(fine):
    """One seed per fraction code, all with the same fine-grain bit, beside towers that would fail
    the em test themselves. Eight seeds keep every candidate in the lists."""
    towers_map = TowerMap()
    phi = EM_PHIS[fine]
    for code, row in enumerate(EM_ROWS):
        towers_map.put(row, phi, 200 + 10 * code + phi, had=code, fine=fine)
        towers_map.put(row, phi + 1, 90, had=7, fine=1)
        towers_map.put(row + 1, phi, 60, had=code, fine=1 - fine)
    return towers_map.words()


def em_plan():
    sets = []
    for had_max, veto in EM_SETS:
        s = candidate_menu()
        s.eg_had_frac_max = had_max
        s.eg_fg_veto = veto
        sets.append(s)
    maps = [em_map(0), em_map(1)]
    return Plan(sets, lambda k: maps[k % 2], 12 + 2 * len(sets))


def em_verify(plan, result, bench):
    cases = set()
    for exp in sent_expected(result, bench):
        raw = sent_towers(bench, exp.bcid)
        s = exp.settings
        for code, row in enumerate(EM_ROWS):
            for phi in EM_PHIS:
                if not raw[row, phi] & 0x3FF:
                    continue
                fine = int(raw[row, phi]) >> 13 & 1
                em = bool(exp.front.cond.em[row, phi])
                assert listed_at(exp, TAU, row, phi) is not None, f"seed ({row}, {phi}) is not a tau candidate"
                assert (listed_at(exp, EG, row, phi) is not None) == em, f"seed ({row}, {phi}) with em {em}"
                cases.add((int(np.sign(code - s.eg_had_frac_max)), fine, s.eg_fg_veto, em))
    for sign in (-1, 0, 1):
        for fine in (0, 1):
            for veto in (0, 1):
                assert any(c[:3] == (sign, fine, veto) for c in cases), f"no seed with {(sign, fine, veto)}"
    return f"(fraction code against the maximum, fine grain, veto, em) seen: {sorted(cases)}"


@cocotb.test()
async def test_em_bit_fraction_and_fine_grain(dut):
    """Fraction codes below, at and above EG_HAD_FRAC_MAX with the fine-grain bit set and clear and
    the veto on and off, switched by commits under traffic: only seeds with the em bit become e/gamma
    candidates, every seed a tau candidate (DR14)."""
    plan = em_plan()
    run, result = await run_plan(dut, plan)
    dut._log.info(em_verify(plan, result, run.tb))


# TIES, PHI WRAP AND EDGE ROWS
TIE_SEEDS = [(10, 20), (20, 30), (30, 40), (40, 50), (47, 60), (25, 5), (25, 65), (35, 5), (45, 5)]
EDGE_SEEDS = [(5, 71), (15, 1), (27, 70), (4, 35), (59, 8), (6, 50), (57, 25)]


def ties_map():
    """Equal towers in phi, in eta, on both diagonals and in a square, and equal candidate ETs in
    several rows."""
    return TowerMap().add({
        (10, 20): 400, (10, 21): 400,                      # phi: the lower phi is the seed
        (20, 30): 400, (21, 30): 400,                      # eta: the lower row is the seed
        (30, 40): 350, (31, 41): 350,                      # diagonal
        (40, 50): 350, (41, 49): 350,                      # other diagonal
        (47, 60): 300, (47, 61): 300, (48, 60): 300, (48, 61): 300,
        (25, 5): 250, (35, 5): 250, (45, 5): 250, (25, 65): 250,
    }).words()


def edges_map():
    """Seeds across phi 0, on the first and last central rows, and taus whose 9x9 reaches the
    forward rows. Forward towers sit beside the edge seeds, one of them above a central tower
    that it keeps from being a seed, and larger ones on rows 0 and 63 that are no candidates."""
    last = N_ROWS - 1
    return TowerMap().add({
        (5, 71): 300, (5, 0): 300,                         # equal across phi 0
        (15, 1): 450, (15, 0): 200, (16, 71): 60, (14, 71): 40, (17, 2): 30, (15, 70): 80, (13, 68): 70,
        (27, 70): 500, (27, 71): 210, (28, 1): 50, (26, 3): 90,
        (4, 35): 500, (5, 35): 200, (4, 37): 60, (6, 33): 45, (3, 35): 150, (0, 36): 400,
        (59, 8): 500, (58, 8): 200, (59, 6): 55, (57, 10): 35, (60, 8): 300, (last, 9): 450,
        (6, 50): 600, (7, 50): 300, (4, 46): 100, (10, 54): 120, (4, 54): 90, (5, 47): 80, (2, 52): 70,
        (57, 25): 600, (56, 25): 250, (59, 21): 110, (53, 29): 130, (59, 29): 70, (61, 26): 90,
        (4, 20): 300, (3, 20): 400,                        # a forward neighbour above a central tower
    }).words()


def ties_plan():
    s = candidate_menu()
    s.eg_seed_threshold = 150
    s.tau_seed_threshold = 150
    maps = [ties_map(), edges_map()]
    iso = thresholds_at(maps[1], s, [(EG, 15, 1, 0), (TAU, 6, 50, -1), (TAU, 57, 25, 0), (EG, 4, 35, -1),
                                     (TAU, 27, 70, 0), (EG, 59, 8, 0), (TAU, 15, 1, 0)])
    return Plan([s], lambda k: maps[k % 2], 16, iso)


def ties_verify(plan, result, bench):
    ties = [exp for exp in result.expected if exp.front.cond.et[10, 21] == 400]
    wraps = [exp for exp in result.expected if exp.front.cond.et[5, 0] == 300]
    assert ties and wraps, "both maps must be decided"
    for exps, want in ((ties, TIE_SEEDS), (wraps, EDGE_SEEDS)):
        for kind in (EG, TAU):
            got = sorted((c.row, c.phi) for c in listed(exps[0], kind))
            assert got == sorted(want), f"{KIND_NAMES[kind]} candidates {got}, stimulus meant {sorted(want)}"
    order = [(c.row, c.phi) for c in listed(ties[0], EG) if c.et == 250]
    assert order == [(25, 5), (25, 65), (35, 5), (45, 5)], f"equal-ET order {order}"
    flags = sorted({(c.row, c.phi, c.iso) for exp in wraps for kind in (EG, TAU) for c in listed(exp, kind)})
    assert any(not iso for _, _, iso in flags), "no edge candidate failed its threshold"
    return f"edge candidates (row, phi, isolated): {flags}"


@cocotb.test()
async def test_ties_phi_wrap_and_edge_rows(dut):
    """Equal-ET neighbours in eta, in phi and on the diagonals, equal candidate ETs across rows,
    clusters across phi 0, seeds on the first and last central rows with forward towers beside
    them and in their tau windows, forward towers that are never seeds, with some isolation
    thresholds at the model's sums."""
    plan = ties_plan()
    run, result = await run_plan(dut, plan)
    dut._log.info(ties_verify(plan, result, run.tb))


# MANY SEEDS (DR13)
def one_row_map():
    """36 seeds in row 20 (4 of them at the top e/gamma ET) and 18 in row 40 at the same top ET."""
    towers_map = TowerMap()
    for phi in range(0, N_PHI, 2):
        towers_map.put(20, phi, 300 if phi % 9 == 0 else 280)
        towers_map.put(20, phi + 1, 100)
    for phi in range(1, N_PHI, 4):
        towers_map.put(40, phi, 300)
        towers_map.put(40, phi + 1, 100)
    return towers_map.words()


def densest_map(rng):
    """A seed on every even central row and even phi (1,008, the most an event can hold, since
    the even forward rows hold no candidate), a few at a higher ET in random rows, the rest tied."""
    towers_map = TowerMap()
    towers_map.et[:, :] = 50
    towers_map.et[0::2, 0::2] = 200
    for _ in range(5):
        towers_map.et[2 * int(rng.integers(CENTRAL_FIRST // 2, CENTRAL_LAST // 2 + 1)),
                      2 * int(rng.integers(0, 36))] = 300
    towers_map.had[:, :] = rng.integers(0, 8, size=(N_ROWS, N_PHI))
    return towers_map.words()


def scattered_map(rng):
    """Twenty isolated seeds of one ET in random rows and phis, and four higher ones."""
    towers_map = TowerMap()
    rows = rng.choice(np.arange(CENTRAL_FIRST, CENTRAL_LAST + 1, 3), size=16, replace=False)
    spots = [(int(r), int(p)) for r in rows for p in rng.choice(np.arange(0, N_PHI, 6), size=2, replace=False)]
    for index, (row, phi) in enumerate(spots[:24]):
        towers_map.put(row, phi, 400 if index < 20 else 650)
    return towers_map.words()


def many_seeds_plan():
    s = candidate_menu()
    s.eg_seed_threshold = 10
    s.tau_seed_threshold = 150
    s.eg_had_frac_max = 5
    rng = np.random.default_rng(91)
    maps = [one_row_map(), densest_map(rng), scattered_map(rng), densest_map(rng), scattered_map(rng)]
    return Plan([s], lambda k: maps[k % len(maps)], 16)


def many_seeds_verify(plan, result, bench):
    counts = found_counts(result)
    assert any(tau == 1008 for _, tau in counts), "the densest event did not reach the model"
    assert any(eg == 54 and tau == 54 for eg, tau in counts), "36 + 18 seeds of two rows not all found"
    ties = 0
    for exp in result.expected:
        for kind in (EG, TAU):
            entries = listed(exp, kind)
            assert len(entries) == min(clusters.N_LIST, counts[result.expected.index(exp)][kind])
            top = [c for c in entries if c.et == entries[0].et] if entries else []
            ties += len({c.row for c in top}) > 1
    assert ties, "no list with equal ETs across rows"
    return f"found counts (e/gamma, tau): {counts}, {ties} lists with the top ET in several rows"


@cocotb.test()
async def test_many_seeds_and_list_ties(dut):
    """36 seeds in one row, 1,008 seeds in an event and more than 12 candidates of each kind with
    equal ET across rows: lists in ET, row and phi order and the found counts (DR13)."""
    plan = many_seeds_plan()
    run, result = await run_plan(dut, plan)
    dut._log.info(many_seeds_verify(plan, result, run.tb))


# SATURATION (DR11)
SAT_CLUSTERS = [
    # (row, phi, shape, delta): each in its own eta bin
    (5, 10, "lone", 1), (19, 30, "lone", -1), (33, 50, "lone", 0),
    (47, 10, "pair", 1), (12, 50, "pair", -1), (26, 10, "pair", 0),
    (40, 30, "edge", 1), (52, 50, "edge", -1),
]


def lone_saturated(towers_map, row, phi, extra=0):
    towers_map.put(row, phi, 700, sat=True)
    towers_map.add({(row - 2, phi): 90 + extra, (row + 2, phi + 1): 70, (row, phi - 2): 60, (row + 4, phi - 3): 100})


def saturated_pair(towers_map, row, phi, extra=0, edge=False):
    """A seed at 1,023 with a second saturated tower in its 3x3, on the diagonal or on an edge."""
    towers_map.put(row, phi, 1023)
    towers_map.put(row + 1, phi if edge else phi + 1, 800, sat=True)
    towers_map.add({(row, phi + 1): 400, (row - 1, phi - 1): 150, (row - 2, phi + 2): 80 + extra,
                    (row + 3, phi - 3): 120})


def saturation_plan():
    s = candidate_menu()
    s.eg_seed_threshold = 160
    s.tau_seed_threshold = 160
    maps = []
    for extra in (0, 1):
        towers_map = TowerMap()
        for row, phi, shape, _ in SAT_CLUSTERS:
            if shape == "lone":
                lone_saturated(towers_map, row, phi, extra)
            else:
                saturated_pair(towers_map, row, phi, extra, edge=shape == "edge")
        maps.append(towers_map.words())
    found = preview(maps[0], s)
    for row, phi, _, _ in SAT_CLUSTERS:
        for kind in (EG, TAU):
            c = candidate_at(found, kind, row, phi)
            assert c.sat and c.et == ET_FIELD_FULL and iso_et_bin(c.et) == 15, c
    iso = thresholds_at(maps[0], s, [(kind, row, phi, delta) for row, phi, _, delta in SAT_CLUSTERS
                                     for kind in (EG, TAU)])
    return Plan([s], lambda k: maps[k % 2], 16, iso)


def saturation_verify(plan, result, bench):
    flags = set()
    for exp in sent_expected(result, bench):
        for row, phi, shape, _ in SAT_CLUSTERS:
            for kind in (EG, TAU):
                c = listed_at(exp, kind, row, phi)
                assert c is not None and c.sat and c.et == ET_FIELD_FULL
                flags.add((kind, shape, c.iso))
    for kind in (EG, TAU):
        for shape in ("lone", "pair", "edge"):
            assert {(kind, shape, 0), (kind, shape, 1)} <= flags, f"{KIND_NAMES[kind]} {shape} not both ways"
    return f"(kind, shape, isolated) seen: {sorted(flags)}"


@cocotb.test()
async def test_saturated_candidates(dut):
    """A lone saturated seed and saturated towers inside a tau 3x3 (on the diagonal and on an edge),
    each with thresholds just above, at and just below the isolation sum of the raw ET (DR11)."""
    plan = saturation_plan()
    run, result = await run_plan(dut, plan)
    dut._log.info(saturation_verify(plan, result, run.tb))


# TAU ISOLATION ABOVE 16 BITS (DR12)
TAU_ROWS = {4: 65534, 17: 65535, 30: 65534, 43: 65535}      # row: threshold of its eta bin
TAU_PHIS = (10, 40)
TAU_SUMS = [
    {4: (65535, 65536), 17: (65534, 73656), 30: (72000, 65534), 43: (65535, 65536)},
    {4: (65534, 73656), 17: (65535, 65536), 30: (65535, 72000), 43: (72000, 65534)},
]


def tau_window(towers_map, row, phi, iso_sum):
    """A 9x9 window whose centre is a tau with ET 9,022 and the given isolation sum."""
    ring = [(dr, dp) for dr in range(-4, 5) for dp in range(-4, 5) if max(abs(dr), abs(dp)) > 1]
    base, extra = divmod(iso_sum, len(ring))
    for index, (dr, dp) in enumerate(ring):
        value = base + (index < extra)
        towers_map.put(row + dr, phi + dp, value, sat=value >= 1023)
    for dr in (-1, 0, 1):
        for dp in (-1, 0, 1):
            towers_map.put(row + dr, phi + dp, 1000)
    towers_map.put(row, phi, 1022)


def tau_plan():
    s = candidate_menu()
    s.eg_seed_threshold = 150
    s.tau_seed_threshold = 150
    maps = []
    for sums in TAU_SUMS:
        towers_map = TowerMap()
        for row, pair in sums.items():
            for phi, iso_sum in zip(TAU_PHIS, pair):
                tau_window(towers_map, row, phi, iso_sum)
        maps.append(towers_map.words())
        found = preview(maps[-1], s)
        for row, pair in sums.items():
            for phi, iso_sum in zip(TAU_PHIS, pair):
                c = candidate_at(found, TAU, row, phi)
                assert (c.iso_sum, c.et) == (iso_sum, 9022), f"tau at ({row}, {phi}): {c}"
    iso = [(TAU, s.calib_bin[row], 15, threshold) for row, threshold in TAU_ROWS.items()]
    return Plan([s], lambda k: maps[k % 2], 16, iso)


def tau_verify(plan, result, bench):
    seen = set()
    for exp in sent_expected(result, bench):
        for row, threshold in TAU_ROWS.items():
            for phi in TAU_PHIS:
                c = listed_at(exp, TAU, row, phi)
                assert c is not None, f"tau at ({row}, {phi}) not listed"
                seen.add((c.iso_sum, threshold, c.iso))
    for iso_sum in (65534, 65535, 65536, 72000, 73656):
        assert {(iso_sum, 65534), (iso_sum, 65535)} <= {(a, b) for a, b, _ in seen}, f"sum {iso_sum} not tried"
    return f"(sum, threshold, isolated) seen: {sorted(seen)}"


@cocotb.test()
async def test_tau_isolation_above_16_bits(dut):
    """Tau isolation sums of 65,534, 65,535, 65,536, 72,000 and 73,656 against thresholds 65,534 and
    65,535: 65,535 passes every sum, 65,534 fails the sums from 65,535 (DR12)."""
    plan = tau_plan()
    run, result = await run_plan(dut, plan)
    dut._log.info(tau_verify(plan, result, run.tb))


# ZEROED, MASKED AND HOT TOWERS UNDER SEEDS
ZERO_LANE = 7                  # phi 14 and 15
WINDOW_LANE = 20               # phi 40 and 41, inside the windows of the seed at (20, 43)
MASKED = (12, 50)
HOT = (45, 20)


def covered_map():
    return TowerMap().add({
        (30, 14): 500, (30, 13): 300, (30, 12): 100, (31, 15): 200,       # seed on the zeroed lane
        (20, 43): 400, (20, 41): 150, (21, 40): 120, (19, 42): 60,       # lane 20 inside a window
        (12, 50): 600, (12, 51): 400, (13, 50): 90,                      # manual mask
        (45, 20): 900, (45, 21): 350, (44, 22): 70,                      # hot tower
    }).words()


def covered_plan():
    s = candidate_menu()
    s.eg_seed_threshold = 50
    s.tau_seed_threshold = 50
    s.hot_enable = 1
    s.hot_threshold = 800
    s.hot_rise = 128
    s.hot_fall = 16
    s.hot_mask_level = 128
    s.hot_release_level = 0
    towers_map = covered_map()

    def lane_error(k, lane):
        bad = (lane == ZERO_LANE and k % 2) or (lane == WINDOW_LANE and k % 3 == 0)
        return "crc" if bad else None
    return Plan([s], lambda k: towers_map, 16, lane_error=lane_error, manual=[MASKED])


def covered_verify(plan, result, bench):
    reached = {"lane": False, "window lane": False, "mask": False, "hot": False, "hot seed": False}
    for exp in sent_expected(result, bench):
        if exp.verdicts[ZERO_LANE] != towers.GOOD and listed_at(exp, EG, 30, 13) and not listed_at(exp, EG, 30, 14):
            reached["lane"] = True
        if exp.verdicts[WINDOW_LANE] != towers.GOOD and listed_at(exp, EG, 20, 43):
            reached["window lane"] = True
        if listed_at(exp, TAU, 12, 51) and not exp.front.cond.em[MASKED] and not listed_at(exp, TAU, *MASKED):
            reached["mask"] = True
        if listed_at(exp, TAU, 45, 21) and not listed_at(exp, TAU, *HOT):
            reached["hot"] = True
        if listed_at(exp, TAU, *HOT):
            reached["hot seed"] = True
    assert all(reached.values()), f"a covered tower case was not reached: {reached}"
    return f"cases reached: {reached}"


@cocotb.test()
async def test_zeroed_masked_and_hot_seeds(dut):
    """Lanes with CRC errors, a manual mask bit and an auto-masked hot tower under would-be seeds and
    inside isolation windows: the zeroed towers carry no ET and no em bit, and their neighbours take
    over as seeds."""
    plan = covered_plan()
    run, result = await run_plan(dut, plan, counters=True)
    dut._log.info(covered_verify(plan, result, run.tb))


# ISOLATION TABLE WRITES RACING EVENTS
RACE_BIN = 2
RACE_ROWS = [6 + 4 * n for n in range(12)]       # central rows of eta bin 2 when the bin is row mod 4


def race_map(rng):
    """One cluster per row of the raced eta bin, e/gamma and tau ET 300 (isolation ET bin 12), with
    isolation sums that differ from row to row."""
    towers_map = TowerMap()
    for index, row in enumerate(RACE_ROWS):
        phi = (7 * index) % 60 + 5
        towers_map.put(row, phi, 200)
        towers_map.put(row, phi + 1, 100)
        towers_map.put(row - 2 if row >= 2 else row + 2, phi - 2, 10 + 6 * index + int(rng.integers(0, 3)))
        towers_map.put(row, phi + 4, 20 + 5 * index)
    return towers_map.words()


RACE_PLAN = [
    # (event index, issue phase, writes as (kind, threshold step)). A threshold is written again
    # only after an event that is bound to see it, but for the pairs written back to back.
    (0, 32, [(EG, 0)]), (2, 86, [(TAU, 0)]), (4, 100, [(EG, 1), (TAU, 1)]), (6, 110, [(EG, 2)]),
    (8, 120, [(TAU, 2), (TAU, 3)]), (10, 130, [(EG, 3), (EG, 4)]), (12, 137, [(EG, 5), (TAU, 4)]),
    (14, 110, [(TAU, 5)]), (16, 108, [(EG, 6)]), (18, 160, [(TAU, 6), (EG, 7)]), (22, 62, [(EG, 8)]),
    (22, 184, [(TAU, 7)]), (24, 114, [(EG, 9)]), (26, 114, [(TAU, 8)]),
]
RACE_LEVELS = [0, 400, 60, 400, 0, 120, 400, 40, 400, 0, 90]


@cocotb.test()
async def test_isolation_writes_race_events(dut):
    """Isolation thresholds written at phases spread over events while rows of the written eta bin
    pass: each row's flags show the old or the new threshold with the rows split in stream order,
    events released after a write show it, and every record and decision matches the model for the
    content seen."""
    s = candidate_menu()
    s.calib_bin = [row % 4 for row in range(N_ROWS)]
    s.eg_seed_threshold = 150
    s.tau_seed_threshold = 150
    rng = np.random.default_rng(93)
    race_maps = [race_map(rng) for _ in range(4)]
    preview_found = preview(race_maps[0], s)
    for row in RACE_ROWS:
        for kind in (EG, TAU):
            c = candidate_at(preview_found, kind, row, (7 * RACE_ROWS.index(row)) % 60 + 5)
            assert iso_et_bin(c.et) == 12 and c.iso_sum < 400
    n_events = 44
    run = ClusterRun(dut, n_events)
    race = IsoRace(run.tb)
    await run.start(s)
    run.send(lambda k: race_maps[k % len(race_maps)])
    await run.run(10)
    p0 = await run.first_phase0()
    start = (cycle() - p0) // EVENT_CLKS + 1
    assert start + RACE_PLAN[-1][0] + 4 < n_events - 8
    for index, phase, writes in RACE_PLAN:
        target = p0 + EVENT_CLKS * (start + index) + phase
        if cycle() > target:
            dut._log.info(f"phase {phase} of event {index} already passed")
        await run.tb.wait_cycle(target)
        for kind, step in writes:
            done = await run.tb.write_iso(kind, RACE_BIN, 12, RACE_LEVELS[step % len(RACE_LEVELS)])
            dut._log.info(f"{KIND_NAMES[kind]} threshold {RACE_LEVELS[step % len(RACE_LEVELS)]} issued at phase "
                          f"{phase} of event {index}, done at phase {done - p0 - EVENT_CLKS * (start + index)}")
    await run.tb.drain()
    result = check_run(run.tb, prepare_model=race.install)
    result.errors = race.errors + result.errors
    race.report(dut._log)
    assert_clean(dut, result)
    for kind in (EG, TAU):
        races = race.races(kind)
        unseen = race.unseen_writes(kind)
        dut._log.info(f"{KIND_NAMES[kind]}: {len(races)} events with a write in flight, "
                      f"{len(race.split_events(kind))} with rows on both sides of a write")
        assert len(races) >= 5, f"only {len(races)} events had a {KIND_NAMES[kind]} write in flight"
        assert not unseen, f"no event was bound to see {KIND_NAMES[kind]} writes {unseen}"
    splits = sum(len(race.split_events(kind)) for kind in (EG, TAU))
    assert splits, "no event had its rows on both sides of a threshold write"
    for kind in (EG, TAU):
        last = [w for w in run.tb.iso_writes if w.kind == kind][-1]
        got = await run.tb.read(clusters.iso_window_addr(kind, RACE_BIN, 12))
        assert got == last.value, f"{KIND_NAMES[kind]} threshold reads {got}, last written {last.value}"


# THRESHOLD COMMITS RACING EVENTS
def commit_set(rng, base):
    s = base.copy()
    s.eg_seed_threshold = int(rng.integers(0, 300))
    s.tau_seed_threshold = int(rng.integers(0, 300))
    s.eg_had_frac_max = int(rng.integers(0, 8))
    s.eg_fg_veto = int(rng.integers(0, 2))
    for c in s.eg_cond[:4] + s.tau_cond[:4]:
        c.et = int(rng.integers(0, 1500))
        c.iso = int(rng.integers(0, 2))
    for item in s.item[:4]:
        item.eg_min = int(rng.integers(0, 6))
        item.tau_min = int(rng.integers(0, 6))
    return s


@cocotb.test()
async def test_threshold_commits_race_events(dut):
    """e/gamma and tau seed thresholds, em rule, conditions and item minima committed as fast as the
    block takes them under traffic: each copy waits while the target bank is named by an event in
    flight, and every event matches the set that the bank rule gives it."""
    n_commits = 24 if LONG else 10
    n_events = 16 + 3 * n_commits
    run = ClusterRun(dut, n_events)
    rng = run.sc.rng
    base = candidate_menu()
    iso = [(kind, b, e, int(rng.integers(50, 3000))) for kind in (EG, TAU) for b in range(16) for e in (11, 12, 13, 14)]
    await run.start(base, iso[::3])
    run.send(lambda k: full_occupancy_towers(rng, n_clusters=12))
    await run.run()
    await run.first_phase0()
    for _ in range(n_commits):
        new = commit_set(rng, base)
        for addr, value in regs.settings_writes(new, run.tb.settings):
            await run.tb.write(addr, value)
        done = await run.tb.write(regs.COMMIT, 1)
        run.tb.settings = new.copy()
        run.commits.append((done, new.copy()))
        await ClockCycles(dut.clk_i, int(rng.integers(0, 70)))
    await run.tb.drain()
    phase0s = [dec.cycle - PHASE_DECISION for dec in run.tb.decisions.seen]
    options, copies = commit_bank_options(run.commits, phase0s)
    waited = sum(1 for (done, _), (low, _) in zip(run.commits[1:], copies) if low > done + 1)
    dut._log.info(f"commits done at {[c for c, _ in run.commits[1:]]}, copies expected at {copies}, "
                  f"{waited} waited for a decision")
    result = check_run(run.tb, settings_options=options)
    assert_clean(dut, result)
    used = [next(i for i, (_, s) in enumerate(run.commits) if s is exp.settings or s == exp.settings)
            for exp in result.expected]
    dut._log.info(f"settings set of each event: {used}")
    assert used == sorted(used), "an event went back to an older settings set"
    assert waited >= 2, "no commit had to wait for the target bank"
    assert len(set(used)) >= n_commits // 2, "too few settings sets reached events"
    near = sum(1 for e in range(len(phase0s)) if len(options(e)) > 1)
    dut._log.info(f"{near} events may carry either of two sets")


# RESET IN MID-TRAFFIC
@cocotb.test()
async def test_reset_mid_traffic_with_candidates(dut):
    """Reset in the middle of an event with thresholds written: after it the tables read all ones,
    a threshold write in the first clock waits for INIT_DONE, and the following run of events with
    candidates matches the model."""
    s = candidate_menu()
    run = ClusterRun(dut, 30, budget=16000)
    tb = run.tb
    await run.start(s, [(EG, 5, 12, 100), (TAU, 9, 14, 200), (EG, 0, 0, 0)])
    rng = run.sc.rng
    run.send(lambda k: full_occupancy_towers(rng, n_clusters=8))
    await run.run(10)
    dec = await wait_decisions(tb, 1)
    await tb.wait_cycle(dec.cycle + 40)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    lost = len(tb.decisions.seen)
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    tb.clear(keep_stimulus=True)
    dut.rst_ni.value = 1
    await tb.write_iso(TAU, 3, 15, 1500)
    ident = await tb.read(regs.ID)
    assert ident == regs.ID_VALUE, f"ID reads {ident:#x} after reset"
    for kind, eta_bin, et_bin in [(EG, 5, 12), (TAU, 9, 14), (EG, 0, 0)]:
        got = await tb.read(clusters.iso_window_addr(kind, eta_bin, et_bin))
        assert got == 0xFFFF, f"{KIND_NAMES[kind]} threshold ({eta_bin}, {et_bin}) reads {got:#x} after reset"
    got = await tb.read(clusters.iso_window_addr(TAU, 3, 15))
    assert got == 1500, f"threshold written in the first clock after reset reads {got}"
    dut._log.info(f"{lost} decisions before the reset")
    after = candidate_menu()
    after.eg_seed_threshold = 30
    after.tau_seed_threshold = 60
    for kind in (EG, TAU):
        for eta_bin in range(16):
            await tb.write_iso(kind, eta_bin, int(rng.integers(8, 16)), int(rng.integers(0, 2000)))
    await tb.wait_init()
    await tb.configure(after, slot=5)
    await tb.set_run(1)
    await tb.drain()
    result = check_run(tb)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    assert not any(result.dropped)
    assert sum(eg + tau for eg, tau in found_counts(result)) > 0, "no candidate after the reset"
    # stimulus check: the table writes after the reset must not leave the events without frames
    last_sent = run.sc.phase0(run.sc.n_sent - 1) + EVENT_CLKS // 2
    unsent = [exp.phase0 for exp in result.expected
              if exp.phase0 <= last_sent and any(v != towers.GOOD for v in exp.verdicts)]
    assert not unsent, f"events after the reset without good frames on every lane: phase 0 at {unsent[:6]}"


# RANDOM FULL OCCUPANCY
def random_plan(seed_value, n_events):
    rng = np.random.default_rng(seed_value * 1009 + 17)
    s = random_cluster_settings(rng)
    iso = {}
    for kind in (EG, TAU):
        for _ in range(24):
            iso[(kind, int(rng.integers(0, 16)), int(rng.integers(0, 16)))] = int(rng.integers(0, 6000))
    maps = [full_occupancy_towers(rng) for _ in range(n_events)]
    return Plan([s], lambda k: maps[k], n_events, [key + (value,) for key, value in iso.items()],
                run_phase=int(rng.integers(0, 81)))


def random_verify(plan, result, bench):
    seen = bench.decisions.seen
    latencies = {dec.cycle - (exp.phase0 + PHASE_TRAILER) for dec, exp in zip(seen, result.expected)}
    assert latencies == {LATENCY_AT_LOCK}, f"latencies {latencies}"
    assert len(result.segments) == 1 and all(b.cycle - a.cycle == EVENT_CLKS for a, b in zip(seen, seen[1:]))
    assert all(int((exp.front.cond.et > 0).sum()) == N_ROWS * N_PHI for exp in sent_expected(result, bench))
    counts = found_counts(result)
    fired = [exp.result.fired for exp in sent_expected(result, bench)]
    terms = [exp.result.eg_counts + exp.result.tau_counts for exp in sent_expected(result, bench)]
    assert any(fired) and any(eg for eg, _ in counts) and any(tau for _, tau in counts)
    assert any(any(t) for t in terms), "no e/gamma or tau condition counted a candidate"
    return f"found counts {counts}, fired {[f'{f:#x}' for f in fired]}"


@cocotb.test()
async def test_random_full_occupancy(dut):
    """Towers on every lane in every event, random em bits, thresholds and isolation tables, menus
    that combine e/gamma and tau terms with jets, HT, MHT and mass windows: every event decided at
    phase 181 (116 clocks after the trailer at the lock) one per 81 clocks, and every record leaves
    back to back with tready high."""
    plan = random_plan(seed(), 200 if LONG else 14)
    run = ClusterRun(dut, plan.n_events, backpressure=0.0)
    await run.start(plan.settings[0], plan.iso)
    run.send(plan.towers_of)
    await run.run(plan.run_phase)
    result = await run.finish(counters=True, record_timing=True)
    dut._log.info(random_verify(plan, result, run.tb))
