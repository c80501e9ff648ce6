import cocotb
import numpy as np

from forward.forward_bench import require
from rho.rho_bench import (AREA_ONE, RHO_ONE, RhoRuns, area_for, checked, events, lane_verdicts, noise, preview_jets,
                           rho_settings, row_areas, spec_rho, term, towers_from)
from vymodel.geometry import N_LANES, N_PHI, N_ROWS
from vytb.scenario import LONG, seed, spread_skews
from vytb.top import (EVENT_CLKS, PHASE_DECISION, LaneFrame, assert_clean, check_run, commit_bank_options,
                      commit_under_traffic)

# DR24
JET_ROWS = (3, 4, 5, 6, 7, 8, 55, 56, 57, 58, 59, 60)
EDGE_ONE = (6, 18)        # S - PU = 1 in the high-level events
EDGE_ZERO = (57, 48)      # S - PU = 0 in the high-level events
NOISE_HIGH = 12


def jet_phi(row):
    return 6 * (row - 3) if row < 32 else 36 + 6 * (row - 55)


def window_noise(base, row, phi):
    """The 9x9 sum of the pile-up words around a centre, the centre left out."""
    total = 0
    for dr in range(-4, 5):
        if 0 <= row + dr < N_ROWS:
            for dp in range(-4, 5):
                if dr or dp:
                    total += int(base[row + dr, (phi + dp) % N_PHI])
    return total


def dr24_plan(rng, n, s):
    base = {0: noise(rng, 0, 4), 1: noise(rng, 0, NOISE_HIGH)}
    all_good = lane_verdicts()
    # every jet tower is above the cap, so RHO of a level does not depend on the jet ET
    for level in base.values():
        for row in JET_ROWS:
            level[row, jet_phi(row)] = NOISE_HIGH + 1
    rho = {kind: spec_rho(towers_from(base[kind]).words(), all_good, s.rho_cap)[0] for kind in (0, 1)}
    edge = {}
    for (row, phi), above in ((EDGE_ONE, 1), (EDGE_ZERO, 0)):
        rest = window_noise(base[1], row, phi)
        wanted = rest + 100
        s.rho_jet_area[row] = area_for(rho[1], wanted)
        edge[(row, phi)] = term(rho[1], s.rho_jet_area[row]) - rest + above
    words = []
    for k in range(n):
        t = towers_from(base[k % 2])
        for row in JET_ROWS:
            phi = jet_phi(row)
            if k % 2 and (row, phi) in edge:
                et = edge[(row, phi)]
            elif rng.random() < 0.3:
                et = int(rng.integers(30, 60))
            else:
                et = int(rng.integers(150, 1000))
            t.et[row, phi] = et
        words.append(t.words())
    return words, rho, edge


@cocotb.test()
async def test_rho_jet_rows(dut):
    """Jets in RHO mode centred on rows 3 to 8 and 55 to 60, one per row, each row with its own
    RHO_JET_AREA, the level alternating: raw ET S - floor(RHO * area) as the model, a jet at S - PU = 1
    kept with ET 1 and one at S - PU = 0 gone while its seed holds (DR24)."""
    n = 60 if LONG else 20
    rng = np.random.default_rng(seed() * 2221 + 24)
    s = rho_settings(cap=NOISE_HIGH, pu_mode=1)
    s.rho_jet_area = row_areas(rng, 30, 200)
    words, rho, edge = dr24_plan(rng, n, s)
    dut._log.info(f"RHO {rho[0] / RHO_ONE:.4f} and {rho[1] / RHO_ONE:.4f}, edge jets {edge}, areas of the jet rows "
                  f"{[s.rho_jet_area[r] / AREA_ONE for r in JET_ROWS]}")
    skews = spread_skews(rng)
    runs = RhoRuns(dut, backpressure=0.1, budget=20000 + EVENT_CLKS * (n + 30))
    result = await runs.run(s, lambda k: words[k], n, lane_frame=lambda k, lane: LaneFrame(skew=skews[lane]))
    checked(dut, runs.sc.tb, result)
    exps = events(result)
    require(len(exps) >= n - 10, f"{len(exps)} of {n} sent events decided")
    rows_listed = set()
    gone = kept = 0
    for k, exp in exps.items():
        require(exp.front.rho == rho[k % 2], f"event {k}: RHO {exp.front.rho}, planned {rho[k % 2]}")
        listed = {(j.row, j.phi): j for j in exp.result.jets if j.valid}
        rows_listed |= {row for row, _ in listed}
        found = preview_jets(exp.front, exp.settings)
        for row in JET_ROWS:
            phi = jet_phi(row)
            seeded = bool(found.local_max[row, phi]) and exp.front.cond.et[row, phi] >= s.seed_threshold
            require(seeded, f"event {k}: no seed at ({row}, {phi})")
            if found.raw_et[row, phi] <= 0:
                gone += 1
                require((row, phi) not in listed, f"event {k}: jet ({row}, {phi}) with S - PU <= 0 listed")
            else:
                kept += 1
        if k % 2:
            one = listed.get(EDGE_ONE)
            require(one is not None and one.et == 1, f"event {k}: jet at {EDGE_ONE} {one}, planned ET 1")
            require(EDGE_ZERO not in listed and found.raw_et[EDGE_ZERO] == 0, f"event {k}: jet at {EDGE_ZERO}")
    require(rows_listed >= set(JET_ROWS), f"rows with a listed jet {sorted(rows_listed)}")
    require(gone and kept, f"{gone} planned jets gone to the pile-up term, {kept} kept")
    dut._log.info(f"{len(exps)} events: {kept} planned jets kept, {gone} gone to the pile-up term")


# DR25
HARD_BLOCKS = ((10, 5), (30, 20), (45, 40), (20, 60))      # 5 rows by 4 phi each
N_HOT = 36
N_EDGE = 20
N_MANUAL = 20
SCALED_ROWS = range(20, 25)
SEQUENCE = ("base", "hard", "cap_plus_one", "at_cap", "hot", "hot", "hot_low", "hot_low", "sat_parity", "base")
NOISE_MAX = 8


def dr25_positions(rng):
    """Disjoint central positions for each added kind, zero in the base event."""
    taken = set()
    hard = []
    for row, phi in HARD_BLOCKS:
        hard += [(row + dr, phi + dp) for dr in range(5) for dp in range(4)]
    taken |= set(hard)

    def pick(count):
        out = []
        while len(out) < count:
            spot = (int(rng.integers(4, 60)), int(rng.integers(0, N_PHI)))
            if spot not in taken:
                taken.add(spot)
                out.append(spot)
        return out
    return {"hard": hard, "hot": pick(N_HOT), "hot_low": pick(N_HOT), "at_cap": pick(N_EDGE),
            "cap_plus_one": pick(N_EDGE), "sat": pick(10), "parity": pick(10), "manual": pick(N_MANUAL)}


def dr25_words(rng, cap):
    places = dr25_positions(rng)
    base = towers_from(noise(rng, 0, NOISE_MAX))
    base.blob(27, 36, 700, width=1.1)
    base.blob(50, 10, 400, width=1.5)
    for kind, spots in places.items():
        for row, phi in spots:
            base.et[row, phi] = int(rng.integers(1, NOISE_MAX + 1)) if kind == "manual" else 0
    kinds = {"base": base.words()}
    for kind, fill in (("hard", lambda: int(rng.integers(cap + 1, 400))), ("hot", lambda: 1000),
                       ("hot_low", lambda: cap - 1), ("at_cap", lambda: cap), ("cap_plus_one", lambda: cap + 1)):
        t = towers_from(base.et)
        for row, phi in places[kind]:
            t.et[row, phi] = fill()
        kinds[kind] = t.words()
    t = towers_from(base.et)
    for row, phi in places["sat"]:
        t.put(row, phi, 3, sat=True)
    for row, phi in places["parity"]:
        t.et[row, phi] = 5
        t.bad_parity[row, phi] = True
    kinds["sat_parity"] = t.words()
    return kinds, places["manual"]


@cocotb.test()
async def test_rho_hard_and_hot_towers(dut):
    """Events with four jets of 20 towers above the cap, with 36 towers at 1,000 that fire the hot-tower
    monitor and are auto-masked from the next event on, with saturated and parity-error towers, and with 20
    towers at the cap plus one, each against the same event without them: RHO equal. The same 20 towers at
    exactly the cap raise it, and 36 towers just below the cap raise it by as much whether they are
    auto-masked or not. The cap is 15 on odd seeds, so that the cap plus one is the top threshold count, and
    12 on even ones. Manual masks and ETA_SCALE on towers below the cap change nothing of RHO (DR25)."""
    n = 70 if LONG else 24
    cap = 15 if seed() % 2 else 12
    rng = np.random.default_rng(seed() * 3571 + 25)
    s = rho_settings(cap=cap, pu_mode=1)
    s.rho_jet_area = [81 * AREA_ONE] * N_ROWS
    for row in SCALED_ROWS:
        s.eta_scale[row] = 64
    s.hot_enable = 1
    s.hot_threshold = cap - 1
    s.hot_rise = 128
    s.hot_fall = 128
    s.hot_mask_level = 128
    s.hot_release_level = 0
    kinds, manual = dr25_words(rng, cap)
    all_good = lane_verdicts()
    planned = {kind: spec_rho(words, all_good, cap)[0] for kind, words in kinds.items()}
    dut._log.info(f"cap {cap}, planned RHO {({kind: value / RHO_ONE for kind, value in planned.items()})}")
    same = ("base", "hard", "hot", "cap_plus_one", "sat_parity")
    assert len({planned[kind] for kind in same}) == 1
    assert planned["at_cap"] > planned["base"] and planned["hot_low"] > planned["base"]
    runs = RhoRuns(dut, backpressure=0.1, budget=20000 + EVENT_CLKS * (n + 30))
    result = await runs.run(s, lambda k: kinds[SEQUENCE[k % len(SEQUENCE)]], n, manual=manual, counters=True)
    checked(dut, runs.sc.tb, result)
    exps = events(result)
    require(len(exps) >= n - 10, f"{len(exps)} of {n} sent events decided")
    seen = {}
    masked = set()
    for k, exp in exps.items():
        kind = SEQUENCE[k % len(SEQUENCE)]
        seen.setdefault(kind, set()).add(exp.front.rho)
        if kind.startswith("hot") and SEQUENCE[(k - 1) % len(SEQUENCE)] == kind:
            auto = exp.front.cond.et == 0
            places = [(r, p) for r, p in zip(*np.nonzero(kinds[kind] & 0x3FF == (1000 if kind == "hot" else cap - 1)))
                      if 4 <= r < 60]
            require(all(auto[r, p] for r, p in places), f"event {k}: {kind} towers not auto-masked")
            masked.add(kind)
        require(all(exp.front.cond.et[row, phi] == 0 for row, phi in manual), f"event {k}: manual masks")
    require(masked == {"hot", "hot_low"}, f"kinds seen auto-masked {sorted(masked)}")
    require(set(seen) == set(SEQUENCE), f"kinds decided {sorted(seen)}")
    for kind, values in seen.items():
        require(values == {planned[kind]}, f"{kind}: RHO {values}, planned {planned[kind]}")
    jets = {kind: sorted((j.row, j.phi, j.et) for j in exp.result.jets if j.valid)
            for k, exp in exps.items() for kind in [SEQUENCE[k % len(SEQUENCE)]]}
    require(jets["hard"], "no jet in the events with hard towers")
    dut._log.info(f"jets of the last event of each kind {jets}")


# COMMITS UNDER TRAFFIC
def traffic_words(rng, n):
    out = []
    for _ in range(n):
        t = towers_from(noise(rng, 0, int(rng.integers(0, 16))))
        for _ in range(int(rng.integers(2, 7))):
            t.blob(int(rng.integers(0, N_ROWS)), int(rng.integers(0, N_PHI)), int(rng.integers(80, 1000)),
                   width=float(rng.uniform(0.6, 1.8)))
        out.append(t.words())
    return out


def rho_change(rng):
    def change(new):
        new.rho_cap = int(rng.integers(0, 16))
        if rng.random() < 0.6:
            new.pu_mode ^= 1
        for table in (new.rho_jet_area, new.rho_eg_area, new.rho_tau_area):
            for row in rng.choice(N_ROWS, size=6, replace=False):
                table[int(row)] = 0xFFFF if rng.random() < 0.1 else int(rng.integers(0, 160 * AREA_ONE))
    return change


@cocotb.test()
async def test_rho_commit_under_traffic(dut):
    """RHO_CAP, PU_MODE and rows of the three area tables committed under traffic with the pile-up level
    changing from event to event: each copy waits for the decision of the last event of the target bank,
    so it lands while the rows of a later event arrive, and every event matches the set of its bank."""
    n = 90 if LONG else 36
    rng = np.random.default_rng(seed() * 5557 + 26)
    s = rho_settings(cap=8, pu_mode=1)
    s.rho_jet_area = row_areas(rng, 20, 140)
    s.rho_eg_area = row_areas(rng, 1, 80)
    s.rho_tau_area = row_areas(rng, 1, 80)
    words = traffic_words(rng, n)
    runs = RhoRuns(dut, backpressure=0.1, budget=20000 + EVENT_CLKS * (n + 30))
    sc = runs.sc
    await sc.start(s)
    tb = sc.tb
    skews = spread_skews(rng)
    bad = {k: int(rng.integers(0, N_LANES)) for k in range(n) if rng.random() < 0.3}
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if bad.get(k) == lane else None),
            towers_of=lambda k: words[k])
    await sc.run_at(0, 30)
    commits = await commit_under_traffic(tb, rng, 20 if LONG else 10, rho_change(rng), 90)
    await tb.drain()
    phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
    options, copies = commit_bank_options(commits, phase0s)
    arrival = sorted({(low - phase0s[0]) % EVENT_CLKS for low, _ in copies})
    dut._log.info(f"commit writes done at {[c for c, _ in commits[1:]]}, copies expected at {copies}, at phases "
                  f"{arrival} of the event then arriving")
    result = check_run(tb, settings_options=options)
    assert_clean(dut, result)
    result.n_sent = n
    used = [next(i for i, (_, st) in enumerate(commits) if st == exp.settings) for exp in result.expected]
    dut._log.info(f"settings set of each event: {used}")
    assert used == sorted(used), "an event went back to an older settings set"
    checked(dut, tb, result)
    exps = list(events(result).values())
    require(len(set(used)) >= 4, f"events used only the sets {sorted(set(used))}")
    require(len({exp.settings.rho_cap for exp in exps}) >= 3, "fewer than three caps in use")
    require({exp.settings.pu_mode for exp in exps} == {0, 1}, "PU_MODE not both ways")
    require(any(9 <= phase <= 72 for phase in arrival), f"no copy while rows arrive: phases {arrival}")
