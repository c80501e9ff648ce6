import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import vytb  # noqa: F401
from vymodel import frames, geometry, regs, towers
from vymodel.mass import m2_code
from vymodel.settings import Settings
from vytb.clock import cycle
from vytb.scenario import Scenario, spread_skews
from vytb.top import EVENT_CLKS, N_PHI, N_ROWS, PHASE_DECISION, RELEASE_ROW0, LaneFrame

LAST_ROW = N_ROWS - 1


def tower_map(points, sat=()):
    """Raw tower words with the given (row, phi) -> ET, the towers in `sat` with the saturation bit."""
    et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    for (row, phi), value in points.items():
        et[row, phi] = value
    words = et.copy()
    for row, phi in sat:
        words[row, phi] |= frames.SAT_BIT
    return frames.fix_parity(words).astype(np.uint16)


def always_true_items(settings):
    """Every item true in every event: a veto term with an empty mask always holds."""
    for item in settings.item:
        item.use_veto = 1
        item.veto_mask = 0
        item.prescale = 256


# Single-tower jets: with nothing around them the raw and calibrated ET is the tower ET.
# One jet sits in a forward row, so that one pair takes its dEta from the row positions.
MASS_JETS = {(14, 5): 300, (34, 20): 500, (61, 50): 200}


def pair_deta(row_a, row_b):
    return abs(geometry.eta_position(row_a) - geometry.eta_position(row_b))


def mass_pairs():
    """(code, dEta) of every pair of MASS_JETS, by the reference model's m² code."""
    jets = list(MASS_JETS.items())
    pairs = []
    for i in range(len(jets)):
        for j in range(i + 1, len(jets)):
            (ri, pi), ei = jets[i]
            (rj, pj), ej = jets[j]
            dphi = abs(pi - pj)
            dphi = min(dphi, N_PHI - dphi)
            deta = pair_deta(ri, rj)
            pairs.append((m2_code(ei, ej, deta, dphi), deta))
    return sorted(pairs)


@cocotb.test()
async def test_buckets_empty_full_and_clamped(dut):
    """Every bucket filled to its depth and clamped under DAQ busy, then emptied by an accept."""
    sc = Scenario(dut, backpressure=0.1, budget=3000 + 81 * 40)
    s = Settings.default()
    always_true_items(s)
    s.cost_base = 1000
    s.cost_per_tower = 0
    for bucket in s.bucket:
        bucket.credit = 250
        bucket.depth = 1000
    await sc.start(s)
    dut.daq_busy_i.value = 1
    skews = spread_skews(sc.rng)
    n = 24
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 30)

    # busy ends mid-event, far from the clock at which the throttle samples it
    release = sc.phase0(14) + 40
    await sc.tb.wait_cycle(release)
    dut.daq_busy_i.value = 0

    result = await sc.finish(busy_of=lambda decision_cycle: int(decision_cycle - 10 < release))
    accepts = [dec.accept for dec in sc.tb.decisions.seen]
    vetoes = [r.result.veto for r in result.expected]
    dut._log.info(f"accepts {accepts}")
    assert any(accepts) and not all(accepts), "the busy and accepting phases did not both happen"
    assert any(vetoes), "no event vetoed by busy"


@cocotb.test()
async def test_rules_at_limit(dut):
    """Each trigger rule alone at its limit, the rules switched by commits under traffic."""
    per_rule = 4
    n = 12 + 4 * per_rule
    sc = Scenario(dut, backpressure=0.1, budget=3000 + 81 * (n + 20))
    tb = sc.tb

    def rule_settings(index):
        s = Settings.default()
        always_true_items(s)
        s.cost_base = 200
        for bucket in s.bucket:
            bucket.credit = 5000
            bucket.depth = 20000
        s.rule[index].enable = 1
        s.rule[index].max_accepts = 1 if index < 3 else 2
        s.rule[index].window = index + 2
        return s

    await sc.start(rule_settings(0))
    skews = spread_skews(sc.rng)
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 30)
    commits = [(0, tb.settings.copy())]
    while not tb.decisions.seen:
        await RisingEdge(dut.clk_i)
    p0 = tb.decisions.seen[0].cycle - PHASE_DECISION
    for index in range(1, 4):
        await ClockCycles(dut.clk_i, per_rule * EVENT_CLKS)
        new = rule_settings(index)
        for addr, value in regs.settings_writes(new, tb.settings):
            await tb.write(addr, value)
        # the COMMIT write ends away from any release start
        k = (cycle() - p0) // EVENT_CLKS + 1
        await tb.wait_cycle(p0 + EVENT_CLKS * k + RELEASE_ROW0 + 30 - 6)
        done = await tb.write(regs.COMMIT, 1)
        tb.settings = new.copy()
        commits.append((done, new.copy()))

    def options(e):
        release = p0 + EVENT_CLKS * e + RELEASE_ROW0
        chosen = [s for done, s in commits if done < release - 3]
        near = [s for done, s in commits if release - 3 <= done <= release + 3]
        return ([chosen[-1]] if chosen else []) + near
    result = await sc.finish(settings_options=options)
    blocked = [e for e, r in enumerate(result.expected) if r.result.veto]
    dut._log.info(f"events vetoed by a rule: {blocked}")
    assert len(blocked) >= 4, "too few rule vetoes"


@cocotb.test()
async def test_window_limits_and_jet_edges(dut):
    """Pair masses at every window's limits, a saturated pair at the largest dEta, jets at the edges and ties."""
    sc = Scenario(dut, backpressure=0.1, budget=3000 + 81 * 30)
    pairs = mass_pairs()
    s = Settings.default()
    for w, window in enumerate(s.window):
        chosen = pairs if w % 2 == 0 else pairs[1:]
        window.m2_low = chosen[0][0]
        window.m2_high = chosen[-1][0]
        window.deta_low = min(d for _, d in chosen)
        window.deta_high = max(d for _, d in chosen)
    s.item[0].use_mass = 1
    s.item[0].win_sel = 0
    s.item[0].win_min = 3
    s.item[1].use_mass = 1
    s.item[1].win_sel = 1
    s.item[1].win_min = 3
    for bucket in s.bucket:
        bucket.credit = 5000
        bucket.depth = 20000
    s.cost_base = 200
    await sc.start(s)

    masses = tower_map(MASS_JETS)
    edges = tower_map({
        (0, 10): 1023, (LAST_ROW, 40): 1023,  # saturated jets on the outer rows, the largest dEta
        (20, 30): 400, (20, 31): 400,        # equal in phi, the lower phi wins
        (35, 60): 400, (36, 60): 400,        # equal in eta, the lower row wins
        (27, 71): 300, (27, 0): 300,         # equal across phi = 0
        (45, 2): 250,                        # window across phi = 0
    }, sat=[(0, 10), (LAST_ROW, 40)])
    skews = spread_skews(sc.rng)
    sc.send(16, lambda k, lane: LaneFrame(skew=skews[lane]), towers_of=lambda k: masses if k % 2 else edges)
    await sc.run_at(0, 30)
    result = await sc.finish()
    backs = [exp.result for exp in result.expected]
    widest = pair_deta(0, LAST_ROW)
    saturated = [r for r in backs if any(c == 0xFFFFFF and d == widest
                                         for c, d in zip(r.masses.code, r.masses.deta))]
    at_limits = [r for r in backs if r.masses.win_count[0] == len(pairs) and r.masses.win_count[1] == 2]
    dut._log.info(f"{len(backs)} events: {len(saturated)} with a saturated pair at dEta {widest}, "
                  f"{len(at_limits)} with every limit pair inside its windows")
    assert saturated and at_limits, "the model saw neither stimulus"


@cocotb.test()
async def test_hot_tower_goes_quiet(dut):
    """A tower fires until it is auto-masked, then goes quiet until its count falls and the mask is released."""
    sc = Scenario(dut, backpressure=0.1, budget=3000 + 81 * 40)
    s = Settings.default()
    s.hot_enable = 1
    s.hot_threshold = 500
    s.hot_rise = 64
    s.hot_fall = 64
    s.hot_mask_level = 128
    s.hot_release_level = 64
    await sc.start(s)
    hot = tower_map({(20, 20): 600, (40, 60): 300})
    quiet = tower_map({(40, 60): 300})
    skews = spread_skews(sc.rng)
    sc.send(24, lambda k, lane: LaneFrame(skew=skews[lane]), towers_of=lambda k: hot if k < 13 else quiet)
    await sc.run_at(0, 30)
    result = await sc.finish(counters=True)
    masked = "".join(str(int(bool(exp.front.quality_flags & towers.QF_AUTO_MASKED))) for exp in result.expected)
    released = sum(exp.masks_released for exp in result.expected)
    dut._log.info(f"auto-masked flag per event: {masked}, masks released {released}")
    assert "1" in masked and masked.endswith("0") and released, "the tower was not masked and released"
