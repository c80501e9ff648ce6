import cocotb
import numpy as np

from forward.forward_bench import Sessions, always_settings, forward_random_towers, patterns_decided, require, sent
from topo.topo_bench import (CODE_SATURATED, RecordChecks, jet_towers, list_codes, list_jets, record_topo,
                             records_by_bcid, require_listed, set_items, tower_list, trijets_of)
from vymodel import mass, trijet
from vymodel.geometry import DETA_MAX
from vymodel.settings import Settings, TrijetWindow
from vytb.scenario import LONG, physics_towers, seed, spread_skews
from vytb.top import LaneFrame

LEAD_IN = 8
OPEN = (0, CODE_SATURATED, 0, DETA_MAX)

# six jets over central rows, the same four alone, and three jets in one row (dEta 0)
SIX = [(20, 0, 700), (30, 20, 600), (44, 40, 500), (12, 60, 400), (36, 10, 300), (50, 30, 200)]
FOUR = SIX[:4]
ONE_ROW = [(30, 0, 650), (30, 24, 550), (30, 48, 450), (10, 12, 350), (50, 36, 250), (63, 60, 150)]
# forward rows only, rows 0 and 63 among them (dEta 95)
FORWARD = [(0, 5, 900), (63, 40, 800), (3, 60, 700), (60, 20, 600), (1, 30, 500), (62, 50, 400)]
FORWARD_SAT = [(0, 5, 1023, True)] + FORWARD[1:]


def design(pattern, specs):
    """Triplet codes, dEta and window counts of a pattern by the model, for choosing the windows."""
    s = Settings.default()
    s.trijet_window = [TrijetWindow(*spec) for spec in specs]
    jets = list_jets(pattern)
    return trijet.trijets(jets, mass.pair_masses(jets, s), s)


def window_settings(specs, pinned_counts):
    """Trijet windows as given; items 1 + 2w and 2 + 2w hold at least k and k + 1 triplets of window w."""
    s = always_settings()
    for win, (low, high, et_min, deta_max) in zip(s.trijet_window, specs):
        win.m2_low, win.m2_high, win.et_min, win.deta_max = low, high, et_min, deta_max
    terms = []
    for w, k in enumerate(pinned_counts):
        terms += [dict(use_trijet=1, trijet_sel=w, trijet_min=k), dict(use_trijet=1, trijet_sel=w, trijet_min=k + 1)]
    set_items(s, terms)
    return s


def cycling(patterns):
    words = [jet_towers(p).words() for p in patterns]
    return lambda k: words[k % len(words)]


async def run_windows(dut, runs, name, specs, patterns, wanted):
    """One session of fixed patterns under four windows. wanted[p] gives the counts pattern p must have by
    the rule, a check that the windows sit on the edges meant."""
    counts = [list(design(p, specs).win_count) for p in patterns]
    for index, want in wanted.items():
        require(counts[index] == want, f"{name}: pattern {index} counts {counts[index]}, meant {want}")
    s = window_settings(specs, counts[0])
    n = LEAD_IN + (6 if LONG else 2) * len(patterns)
    result = await runs.run(s, cycling(patterns), n)
    seen = patterns_decided(result, len(patterns))
    require(sorted(seen) == list(range(len(patterns))), f"{name}: patterns decided {sorted(seen)}")
    got = records_by_bcid(runs.sc.tb)
    for index, exps in sorted(seen.items()):
        for exp in exps:
            require_listed(exp, patterns[index], f"{name} pattern {index}")
            model = trijets_of(exp)
            require(list(model.win_count) == counts[index],
                    f"{name} pattern {index}: model counts {list(model.win_count)}, design {counts[index]}")
            max_code, record_counts, _, _ = record_topo(got[exp.bcid])
            require((max_code, record_counts) == (model.max_code, list(model.win_count)),
                    f"{name} pattern {index}: record word 59 gives {max_code:#08x} {record_counts}")
        dut._log.info(f"{name}, pattern {index}: counts {counts[index]}, largest code {trijets_of(exps[0]).max_code:#08x}, "
                      f"items {exps[0].result.fired:#010x}")
    checks = RecordChecks(dut._log, s.trijet_window)
    errors = checks.check(runs.sc.tb)
    checks.report()
    assert not errors, errors[:5]
    return result


@cocotb.test()
async def test_topo_trijet_window_edges(dut):
    """Trijet windows at a code exactly, one code above and below it, at the ET of a jet and one above, at the
    largest dEta of a triplet and one below, and at dEta 0, on six jets, on four jets (triplets with an empty
    entry never count, even from code 0 and ET 0) and on three jets in one row."""
    runs = Sessions(dut, budget=300000)
    six = design(SIX, [OPEN] * 4)
    ranked = sorted(range(trijet.N_TRIPLETS), key=lambda t: six.codes[t])
    mid = ranked[len(ranked) // 2]
    code, deta = six.codes[mid], six.deta_max[mid]
    below = sum(c < code for c in six.codes)
    dut._log.info(f"edge triplet {trijet.TRIPLETS[mid]}: code {code:#08x}, largest dEta {deta}")
    patterns = [SIX, FOUR, ONE_ROW]

    codes = [(code, code, 0, DETA_MAX), (code + 1, CODE_SATURATED, 0, DETA_MAX), (0, code - 1, 0, DETA_MAX), OPEN]
    first_four = [six.codes[t] for t, trio in enumerate(trijet.TRIPLETS) if max(trio) < 4]
    want_four = [sum(c == code for c in first_four), sum(c > code for c in first_four),
                 sum(c < code for c in first_four), 4]
    await run_windows(dut, runs, "code edges", codes, patterns,
                      {0: [1, trijet.N_TRIPLETS - below - 1, below, 20], 1: want_four})

    ets = sorted(e for _, _, e in SIX)
    fourth = ets[-4]
    et_specs = [(0, CODE_SATURATED, fourth, DETA_MAX), (0, CODE_SATURATED, fourth + 1, DETA_MAX),
                (0, CODE_SATURATED, 0, DETA_MAX), (0, CODE_SATURATED, ets[0], DETA_MAX)]
    await run_windows(dut, runs, "ET edges", et_specs, patterns, {0: [4, 1, 20, 20], 1: [4, 1, 4, 4]})

    deta_specs = [(0, CODE_SATURATED, 0, deta), (0, CODE_SATURATED, 0, deta - 1), (0, CODE_SATURATED, 0, 0), OPEN]
    want = [sum(d <= deta for d in six.deta_max), sum(d < deta for d in six.deta_max), 0, 20]
    one_row = design(ONE_ROW, deta_specs)
    require(one_row.win_count[2] == 1, f"three jets in one row: dEta 0 window counts {one_row.win_count[2]}")
    await run_windows(dut, runs, "dEta edges", deta_specs, patterns, {0: want})


@cocotb.test()
async def test_topo_trijet_forward(dut):
    """Triplets of forward jets in rows 0 to 3 and 60 to 63 (dEta up to 95), against float64 at the row
    centres, and a saturated forward jet that saturates the ten triplets it is in."""
    runs = Sessions(dut)
    plain = design(FORWARD, [OPEN] * 4)
    top = plain.max_code
    deta_cut = sorted(set(plain.deta_max))[-2]
    specs = [OPEN, (0, CODE_SATURATED - 1, 0, DETA_MAX), (0, CODE_SATURATED, 0, deta_cut),
             (top, CODE_SATURATED, 0, DETA_MAX)]
    sat = design(FORWARD_SAT, specs)
    require(sat.max_code == CODE_SATURATED and sum(c == CODE_SATURATED for c in sat.codes) == 10,
            f"saturated forward jet gives codes {[hex(c) for c in sat.codes]}")
    require(max(plain.deta_max) == DETA_MAX, "no triplet at dEta 95")
    await run_windows(dut, runs, "forward", specs, [FORWARD, FORWARD_SAT],
                      {0: [20, 20, sum(d <= deta_cut for d in plain.deta_max), 1],
                       1: [20, 10, sum(d <= deta_cut for d in sat.deta_max), 10]})


# RANDOM EVENTS
def random_settings(rng, raws):
    """Trijet windows spread over the codes that the events will have: window 0 up to a quantile, window 1
    from one, window 2 between two with an ET cut and window 3 between two with a dEta cut."""
    s = always_settings()
    s.seed_threshold = int(rng.integers(10, 40))
    codes = sorted(c for raw in raws for c in list_codes(tower_list(raw, s), s) if c < CODE_SATURATED) or [1 << 22]

    def quantile(q):
        return codes[min(int(q * len(codes)), len(codes) - 1)]
    low, high = sorted(float(q) for q in rng.uniform(0.1, 0.9, size=2))
    spans = [(0, quantile(low)), (quantile(high), CODE_SATURATED), (quantile(low), quantile(high)),
             (quantile(low / 2), quantile((1 + high) / 2))]
    for t, (win, (a, b)) in enumerate(zip(s.trijet_window, spans)):
        win.m2_low, win.m2_high = a, b
        win.et_min = int(rng.integers(20, 400)) if t == 2 else 0
        win.deta_max = int(rng.integers(10, 60)) if t == 3 else DETA_MAX
    set_items(s, [dict(use_trijet=1, trijet_sel=t, trijet_min=int(rng.integers(1, 6))) for t in range(4)]
              + [dict(use_trijet=1, trijet_sel=t, trijet_min=1) for t in range(4)])
    return s


@cocotb.test()
async def test_topo_trijet_random(dut):
    """Random events, half with forward occupancy: every decision and record against the model, and the trijet
    m2 of every valid unsaturated triplet, summed from the record's pair codes by the rule, the largest trijet
    code and the window counts against float64 at the row centres."""
    n = 240 if LONG else 26
    runs = Sessions(dut, backpressure=0.2, budget=4000 + 81 * (n + 30))
    rng = np.random.default_rng(seed() * 6007 + 5)
    raws = [forward_random_towers(rng, sat_rate=0.00005) if k % 2 else physics_towers(rng, sat_rate=0.00005)
            for k in range(n)]
    s = random_settings(rng, raws)
    skews = spread_skews(rng)
    result = await runs.run(s, lambda k: raws[k], n, lane_frame=lambda k, lane: LaneFrame(skew=skews[lane]),
                            run_phase=int(rng.integers(0, 81)))
    checks = RecordChecks(dut._log, s.trijet_window)
    errors = checks.check(runs.sc.tb)
    checks.report()
    events = sent(result)
    full = sum(1 for exp in events if sum(j.valid for j in exp.result.jets[:6]) == 6)
    counts = [trijets_of(exp).win_count for exp in events]
    dut._log.info(f"{len(events)} events, {full} with six jets or more; window counts per event {counts}")
    require(checks.triplets > 0 and checks.forward_triplets > 0, "no triplet, or none with a forward jet, measured")
    for t in range(4):
        require(any(c[t] for c in counts), f"trijet window {t} counted nothing")
    assert not errors, errors[:5]
