import cocotb
import numpy as np

from forward.forward_bench import Sessions, by_sender, require
from topo.topo_bench import (ALONE, COMBINED, Design, RecordChecks, jet_mht_counts_of, jet_towers, random_jets,
                             topo_settings, trijets_of)
from vymodel.geometry import DETA_MAX
from vytb.scenario import LONG, seed, spread_skews
from vytb.top import PHASE_DECISION, LaneFrame, assert_clean, check_run, commit_bank_options, commit_under_traffic

LEAD_IN = 8
@cocotb.test()
async def test_topo_items_terms(dut):
    """Items on the trijet term and the jet-MHT term alone and with the jet, HT, MHT, mass and quality terms,
    fields of the new terms set with the terms off, a prescaled and a masked item, on random isolated jets."""
    n = 160 if LONG else 24
    rng = np.random.default_rng(seed() * 7127 + 9)
    patterns = [random_jets(rng, int(rng.integers(2, 11))) for _ in range(n)]
    for _ in range(20):
        s, design = topo_settings(rng, patterns)
        truth = [[d.item(s.item[i], s) for d in design[LEAD_IN:]] for i in range(18)]
        if all(any(t) and not all(t) for i, t in enumerate(truth) if i in ALONE or i in COMBINED):
            break
        patterns = [random_jets(rng, int(rng.integers(2, 11))) for _ in range(n)]
    runs = Sessions(dut, backpressure=0.1, budget=6000 + 81 * (n + 30))
    words = [jet_towers(p).words() for p in patterns]
    result = await runs.run(s, lambda k: words[k], n)
    events = by_sender(result)
    errors = []
    for k, exp in sorted(events.items()):
        d = Design(patterns[k], s)
        got = (exp.result.sums.mht_phi, list(trijets_of(exp).win_count), list(jet_mht_counts_of(exp)))
        want = (d.mht_phi, list(d.trijets.win_count), d.jet_mht)
        if got != want:
            errors.append(f"event {k}: model MHT_PHI, trijet and jet-MHT counts {got}, the rules give {want}")
        true = [bool(exp.result.true >> i & 1) for i in range(18)]
        if true != [d.item(s.item[i], s) for i in range(18)]:
            errors.append(f"event {k}: model items {exp.result.true:#x} differ from the rules")
    assert not errors, errors[:5]
    exps = [exp for _, exp in sorted(events.items())]
    for i in list(ALONE) + list(COMBINED):
        t = [bool(exp.result.true >> i & 1) for exp in exps]
        require(any(t) and not all(t), f"item {i} true on {sum(t)} of {len(t)} events")
    require(not any(exp.result.true >> 15 & 1 for exp in exps), "an item without a term was true")
    require(any(exp.result.true >> 17 & 1 for exp in exps) and not any(exp.result.fired >> 17 & 1 for exp in exps),
            "masked item")
    dut._log.info(f"{len(exps)} events; items true on {[sum(exp.result.true >> i & 1 for exp in exps) for i in range(18)]}")
    checks = RecordChecks(dut._log, s.trijet_window)
    errors = checks.check(runs.sc.tb)
    checks.report()
    assert not errors, errors[:5]


@cocotb.test()
async def test_topo_commit_under_traffic(dut):
    """Trijet windows, jet-MHT conditions and item topology words committed under traffic: the commit
    waits while the other bank is named by an event in flight and every event matches one whole set."""
    n = 90 if LONG else 36
    rng = np.random.default_rng(seed() * 3301 + 17)
    patterns = [random_jets(rng, int(rng.integers(3, 11))) for _ in range(n)]
    s, _ = topo_settings(rng, patterns)
    runs = Sessions(dut, backpressure=0.1, budget=6000 + 81 * (n + 30))
    sc = runs.sc
    await sc.start(s)
    tb = sc.tb
    words = [jet_towers(p).words() for p in patterns]
    skews = spread_skews(rng)
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane]), towers_of=lambda k: words[k])
    await sc.run_at(0, 30)

    def change(new):
        t = int(rng.integers(0, 4))
        win = new.trijet_window[t]
        win.et_min = int(rng.integers(0, 400))
        win.deta_max = int(rng.integers(0, DETA_MAX + 1))
        cond = new.jet_mht_cond[int(rng.integers(0, 4))]
        cond.lead = int(rng.integers(0, 16))
        cond.dphi_low = int(rng.integers(0, 12))
        cond.dphi_high = int(rng.integers(cond.dphi_low, 37))
        cond.mht_sel = int(rng.integers(0, 4))
        item = new.item[int(rng.integers(1, 14))]
        item.trijet_min = int(rng.integers(0, 8))
        item.jet_mht_count = int(rng.integers(0, 5))
        item.jet_mht_at_most = int(rng.integers(0, 2))
        new.mht2_threshold[1] = int(rng.integers(0, 1 << 22))
    commits = await commit_under_traffic(tb, rng, 10 if not LONG else 20, change, 90)
    await tb.drain()
    phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
    options, copies = commit_bank_options(commits, phase0s)
    dut._log.info(f"commit writes done at {[c for c, _ in commits[1:]]}, copies expected at {copies}")
    result = check_run(tb, settings_options=options)
    assert_clean(dut, result)
    used = [next(i for i, (_, st) in enumerate(commits) if st == exp.settings) for exp in result.expected]
    dut._log.info(f"settings set of each event: {used}")
    assert used == sorted(used), "an event went back to an older settings set"
    require(len(set(used)) >= 4, f"events used only the sets {sorted(set(used))}")
    checks = RecordChecks(dut._log)
    errors = checks.check(tb)
    checks.report()
    assert not errors, errors[:5]
