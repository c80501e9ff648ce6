import cocotb
import numpy as np

from forward.forward_bench import require
from rho.rho_bench import (AREA_MAX, CAP_MAX, EG, KIND_NAMES, RHO_ONE, TAU, THRESHOLD_MAX, RhoRuns, area_for,
                           candidate_at, checked, events, iso_entry, lane_verdicts, listed_at, noise,
                           preview, rho_settings, spec_rho, term, towers_from)
from vymodel.geometry import N_PHI, N_ROWS
from vytb.scenario import LONG, seed, spread_skews
from vytb.top import EVENT_CLKS, LaneFrame

# HIGH TAU SUMS
# row: (threshold, term, sums at phi 10 and 46 in the even events, in the odd events)
TAU_PHIS = (10, 46)
HIGH_ROWS = {
    4: (65534, 0, (65534, 65535), (65536, 73584)),
    13: (65534, 1, (65535, 65536), (65534, 72000)),
    22: (65535, 11, (70000, 73584), (65536, 65535)),
    31: (60000, 6000, (66000, 66001), (70000, 65999)),
    40: (65534, 11, (65545, 65546), (65535, 73584)),
    59: (65535, 5, (70000, 65535), (73584, 65536)),
}
RING_MAX = 1022
RING_HAD = 7
EG_EXACT_ROWS = (13, 31)      # e/gamma thresholds at the even phi-10 sum minus the term


def tau_window(t, row, phi, iso_sum):
    """A 9x9 window whose centre is a tau of ET 9,022 with the given isolation sum. The ring towers fail the
    em test and stay below 1,023, so that the seeds among them neither list as e/gamma candidates nor sort
    ahead of the planned taus as saturated ones."""
    ring = [(dr, dp) for dr in range(-4, 5) for dp in range(-4, 5) if max(abs(dr), abs(dp)) > 1]
    base, extra = divmod(iso_sum, len(ring))
    assert base + (extra > 0) <= RING_MAX
    for index, (dr, dp) in enumerate(ring):
        t.put(row + dr, phi + dp, base + (index < extra), had=RING_HAD)
    for dr in (-1, 0, 1):
        for dp in (-1, 0, 1):
            t.put(row + dr, phi + dp, 1000)
    t.put(row, phi, 1022)


def high_plan(rng, s):
    background = noise(rng, 6, 14)
    words = []
    for parity in (0, 1):
        t = towers_from(background)
        for row, (_, _, even, odd) in HIGH_ROWS.items():
            for phi, iso_sum in zip(TAU_PHIS, (odd if parity else even)):
                tau_window(t, row, phi, iso_sum)
        words.append(t.words())
    all_good = lane_verdicts()
    rho = spec_rho(words[0], all_good, s.rho_cap)[0]
    assert rho == spec_rho(words[1], all_good, s.rho_cap)[0]
    for row, (_, wanted, _, _) in HIGH_ROWS.items():
        s.rho_tau_area[row] = s.rho_eg_area[row] = area_for(rho, wanted)
    front, found = preview(words[0], all_good, s)
    assert front.rho == rho, (front.rho, rho)
    iso = []
    expect = {}
    for row, (threshold, wanted, even, odd) in HIGH_ROWS.items():
        c = candidate_at(found, TAU, row, TAU_PHIS[0])
        assert c.et == 9022 and c.iso_sum == even[0], c
        iso.append((*iso_entry(s, TAU, row, c.et), threshold))
        for parity, sums in ((0, even), (1, odd)):
            for phi, iso_sum in zip(TAU_PHIS, sums):
                flag = int(threshold == THRESHOLD_MAX or iso_sum <= threshold + wanted)
                expect[(TAU, row, phi, parity)] = (iso_sum, threshold, wanted, flag)
    odd_found = preview(words[1], all_good, s)[1]
    for row in EG_EXACT_ROWS:
        wanted = HIGH_ROWS[row][1]
        c = candidate_at(found, EG, row, TAU_PHIS[0])
        threshold = c.iso_sum - wanted
        iso.append((*iso_entry(s, EG, row, c.et), threshold))
        for parity, cands in ((0, found), (1, odd_found)):
            for phi in TAU_PHIS:
                iso_sum = candidate_at(cands, EG, row, phi).iso_sum
                expect[(EG, row, phi, parity)] = (iso_sum, threshold, wanted, int(iso_sum <= threshold + wanted))
    return words, rho, iso, expect


# FULL SCALE RHO
# Every counted tower of every good lane sits at 15, the cap, so RHO is 15.0. Seeds in rows 4 and 59 stand
# right of a lane zeroed by a CRC error and take their sums from the forward rows. Every third event has
# every lane good, RHO_SUM 60,480 and no seed.
OFF_LANES = (5, 23, 32)
FULL_KINDS = 3
FULL_SEEDS = (12, 48, 66)            # phi right of each disabled lane
LOW_NEIGHBOUR = {12: 40, 48: 40, 66: 10}    # forward towers beside the seed, 66 gives another tau ET bin
FULL_ROWS = (4, 59)
SHIFTS = {0: {12: 0, 48: 1, 66: 0}, 1: {12: 2, 48: -1, 66: 0}}
SCALE_SEED_ROW = 1023


def full_words(parity):
    t = towers_from(np.full((N_ROWS, N_PHI), 1022, dtype=np.int64))
    t.et[4:60] = CAP_MAX
    for phi in FULL_SEEDS:
        for row, near, outer in ((4, 3, 2), (59, 60, 61)):
            for dp in (-1, 0, 1):
                t.et[near, phi + dp] = LOW_NEIGHBOUR[phi]
            t.et[outer, phi] = 1000 + SHIFTS[parity][phi]
    return t.words()


def full_plan(s):
    s.eta_scale[4] = s.eta_scale[59] = SCALE_SEED_ROW
    s.eg_seed_threshold = s.tau_seed_threshold = 50
    s.rho_tau_area[4] = AREA_MAX
    s.rho_eg_area[4] = AREA_MAX
    words = [full_words(0), full_words(1), full_words(0)]
    verdicts = lane_verdicts(bad=OFF_LANES)
    rho = spec_rho(words[0], verdicts, s.rho_cap)[0]
    assert rho == CAP_MAX * RHO_ONE == spec_rho(words[1], verdicts, s.rho_cap)[0], rho
    assert spec_rho(words[2], lane_verdicts(), s.rho_cap) == (rho, 36)
    s.rho_tau_area[59] = area_for(rho, 1)
    s.rho_eg_area[59] = area_for(rho, 1) - 1
    assert s.rho_eg_area[59] > 0 and term(rho, s.rho_eg_area[59]) == 0
    fronts = [preview(w, verdicts, s) for w in words[:2]]
    found = fronts[0][1]
    iso = []
    for row in FULL_ROWS:
        tau_term = term(rho, s.rho_tau_area[row])
        eg_term = term(rho, s.rho_eg_area[row])
        tau = candidate_at(found, TAU, row, FULL_SEEDS[0])
        eg = candidate_at(found, EG, row, FULL_SEEDS[0])
        iso.append((*iso_entry(s, TAU, row, tau.et), tau.iso_sum - tau_term))
        iso.append((*iso_entry(s, EG, row, eg.et), 0 if eg_term > eg.iso_sum else eg.iso_sum - eg_term))
        other = candidate_at(found, TAU, row, FULL_SEEDS[2])
        assert iso_entry(s, TAU, row, other.et) != iso_entry(s, TAU, row, tau.et)
        iso.append((*iso_entry(s, TAU, row, other.et), 65534 if row == 4 else THRESHOLD_MAX))
    thresholds = {entry[:3]: entry[3] for entry in iso}
    expect = {}
    for parity, (front, found) in enumerate(fronts):
        assert front.rho == rho
        for row in FULL_ROWS:
            for kind in (EG, TAU):
                area = (s.rho_eg_area if kind == EG else s.rho_tau_area)[row]
                for phi in FULL_SEEDS:
                    c = candidate_at(found, kind, row, phi)
                    threshold = thresholds.get(iso_entry(s, kind, row, c.et), THRESHOLD_MAX)
                    wanted = term(rho, area)
                    flag = int(threshold == THRESHOLD_MAX or c.iso_sum <= threshold + wanted)
                    expect[(kind, row, phi, parity)] = (c.iso_sum, threshold, wanted, flag)
    return words, verdicts, rho, iso, expect


def verify(exps, expect, what, kinds=2):
    """Every planned candidate listed with its sum and the flag that its limit gives, in every event."""
    cases = set()
    for k, exp in exps.items():
        for (kind, row, phi, parity), (iso_sum, threshold, wanted, flag) in expect.items():
            if parity != k % kinds:
                continue
            c = listed_at(exp, kind, row, phi)
            require(c is not None, f"{what} event {k}: {KIND_NAMES[kind]} at ({row}, {phi}) not listed")
            require((c.iso_sum, c.iso) == (iso_sum, flag),
                    f"{what} event {k}: {KIND_NAMES[kind]} at ({row}, {phi}) sum {c.iso_sum} isolated {c.iso}, "
                    f"planned sum {iso_sum} against {threshold} + {wanted}, flag {flag}")
            cases.add((kind, threshold, wanted, iso_sum - threshold - wanted, flag))
    return cases


@cocotb.test()
async def test_rho_isolation_limits(dut):
    """Isolation limits in 17 bits (DR23). First tau sums of 65,534 to 73,656 against thresholds 65,534,
    65,535 and 60,000 with terms 0, 1, 5, 11 and 6,000, each sum at the limit, one above it or far off, and
    e/gamma thresholds at the sum minus the term. Then RHO 15.0, every counted tower of every good lane at the
    cap 15, with areas 0xFFFF (term 15,359), 5 (term 1) and 4 (term 0), thresholds at the sum minus the term,
    sums one and two above it and one below, and 65,534 with the largest term, beside events with every lane
    good and RHO_SUM 60,480. Thresholds are written through the isolation table windows."""
    n = 40 if LONG else 14
    rng = np.random.default_rng(seed() * 8191 + 23)
    skews = spread_skews(rng)
    runs = RhoRuns(dut, backpressure=0.1, budget=40000 + 2 * EVENT_CLKS * (n + 30))

    s = rho_settings(cap=CAP_MAX, pu_mode=1)
    s.eg_seed_threshold = s.tau_seed_threshold = 150
    s.eg_had_frac_max = RING_HAD - 1
    words, rho, iso, expect = high_plan(rng, s)
    dut._log.info(f"high sums: RHO {rho / RHO_ONE:.4f}, thresholds {iso}")
    result = await runs.run(s, lambda k: words[k % 2], n, lane_frame=lambda k, lane: LaneFrame(skew=skews[lane]),
                            iso=iso)
    checked(dut, runs.sc.tb, result)
    exps = events(result)
    require(len(exps) >= n - 10, f"{len(exps)} of {n} sent events decided")
    require(all(exp.front.rho == rho for exp in exps.values()), "RHO moved")
    cases = verify(exps, expect, "high sums")
    for wanted in [(TAU, 65534, 0, 0, 1), (TAU, 65534, 0, 1, 0), (TAU, 65534, 1, 0, 1), (TAU, 65534, 1, 1, 0),
                   (TAU, 65534, 11, 0, 1), (TAU, 65534, 11, 1, 0), (TAU, 60000, 6000, 0, 1),
                   (TAU, 60000, 6000, 1, 0), (TAU, 60000, 6000, 4000, 0)]:
        require(wanted in cases, f"case {wanted} not met")
    require({(t, w, f) for _, t, w, _, f in cases} >= {(65535, 11, 1), (65535, 5, 1)}, "65,535 with a term")
    require({(k, d == 0, f) for k, _, _, d, f in cases if k == EG} >= {(EG, True, 1), (EG, False, 0)},
            "e/gamma at the limit and above it")
    dut._log.info(f"high sums: (kind, threshold, term, sum - limit, isolated) {sorted(cases)}")

    s = rho_settings(cap=CAP_MAX, pu_mode=1)
    words, verdicts, rho, iso, expect = full_plan(s)
    dut._log.info(f"full scale: RHO {rho / RHO_ONE:.4f}, areas {s.rho_tau_area[4]:#x} {s.rho_tau_area[59]:#x} "
                  f"{s.rho_eg_area[59]:#x}, thresholds {iso}")

    def frame(k, lane):
        return LaneFrame(skew=skews[lane], error="crc" if lane in OFF_LANES and k % FULL_KINDS < 2 else None)

    result = await runs.run(s, lambda k: words[k % FULL_KINDS], n + 4, lane_frame=frame, iso=iso)
    checks = checked(dut, runs.sc.tb, result)
    exps = events(result)
    require(len(exps) >= n - 6, f"{len(exps)} of {n + 4} sent events decided")
    for k, exp in exps.items():
        good = 36 if k % FULL_KINDS == 2 else 33
        require((exp.front.rho, exp.front.good) == (rho, good), f"event {k}: RHO {exp.front.rho} G {exp.front.good}")
    require({(CAP_MAX * RHO_ONE, 33), (CAP_MAX * RHO_ONE, 36)} <= checks.values, f"word 9 {sorted(checks.values)}")
    cases = verify(exps, expect, "full scale", FULL_KINDS)
    for wanted in [(TAU, None, 15359, 0, 1), (TAU, None, 15359, 1, 0), (TAU, None, 15359, 2, 0),
                   (TAU, None, 15359, -1, 1), (TAU, None, 1, 0, 1), (TAU, None, 1, 1, 0),
                   (EG, None, 0, 0, 1), (EG, None, 0, 1, 0), (TAU, 65534, 15359, None, 1)]:
        require(any(all(w is None or w == c for w, c in zip(wanted, case)) for case in cases),
                f"case {wanted} not met")
    dut._log.info(f"full scale: (kind, threshold, term, sum - limit, isolated) {sorted(cases)}")
