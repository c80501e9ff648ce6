import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from forward.forward_bench import require
from rho.rho_bench import (EG, KIND_NAMES, RHO_ONE, TAU, RhoRuns, candidate_at, checked, clear_window,
                           enable_mask, events, iso_entry, lane_verdicts, listed_at, noise, preview, record_rho,
                           require_levels, rho_settings, row_areas, spec_rho, term, towers_from)
from vymodel import towers
from vymodel.geometry import N_PHI
from vytb.scenario import LONG, lock_skew, seed, spread_skews
from vytb.top import (EVENT_CLKS, LATENCY_AT_LOCK, PHASE_TRAILER, LaneFrame, assert_clean, check_counters, check_run,
                      split_segments)

CRC_LANE = 21             # phi 42 and 43
LATE_LANE = 9             # phi 18 and 19
OFF_LANE = 33             # phi 66 and 67
SLOW_LANE = 27            # every row on time, trailer at phase 72
SHORT_LANE = 15
HEADER_LANE = 3


def blob_event(rng, base, n_blobs, avoid=()):
    """Fixed pile-up words with a few jets of random shape on top."""
    t = towers_from(base)
    for _ in range(n_blobs):
        row = int(rng.integers(0, 64))
        phi = int(rng.integers(0, N_PHI))
        if phi in avoid:
            continue
        t.blob(row, phi, int(rng.integers(60, 1000)), width=float(rng.uniform(0.6, 1.8)))
    return t.words()


def alternating_frames(skews):
    """A CRC error on one lane in every odd event, one lane missing in every fourth, and in the others a
    trailer at phase 72 after rows all on time, a short frame and a wrong crossing ID, so that lanes whose
    rows were counted are dropped at the release."""
    locked = lock_skew(skews)

    def frame(k, lane):
        skew = skews[lane]
        if k % 2 and lane == CRC_LANE:
            return LaneFrame(skew=skew, error="crc")
        if k % 4 == 3 and lane == LATE_LANE:
            return LaneFrame(error="missing")
        if k % 4 == 1 and lane == SLOW_LANE:
            return LaneFrame(skew=skew, gaps={65: locked + 7 - skew})
        if k % 4 == 1 and lane == SHORT_LANE:
            return LaneFrame(skew=skew, error="short")
        if k % 4 == 1 and lane == HEADER_LANE:
            return LaneFrame(skew=skew, bcid_offset=1)
        return LaneFrame(skew=skew)
    return frame


def planned_verdicts(k, disabled=()):
    out = lane_verdicts([CRC_LANE] if k % 2 else [], disabled)
    if k % 4 == 3:
        out[LATE_LANE] = towers.LATE
    if k % 4 == 1:
        out[SLOW_LANE] = towers.LATE
        out[SHORT_LANE] = towers.LENGTH
        out[HEADER_LANE] = towers.HEADER
    return out


def tune_thresholds(rng, previews, s):
    """Isolation thresholds of the entries that the previewed candidates use, halfway between the limits
    that the two pile-up levels give, so that the flags follow RHO."""
    limits = {}
    for front, found in previews:
        for kind, cands in ((EG, found.eg_candidates), (TAU, found.tau_candidates)):
            area = s.rho_eg_area if kind == EG else s.rho_tau_area
            for c in cands:
                entry = iso_entry(s, kind, c.row, c.et)
                limits.setdefault(entry, []).append(c.iso_sum - term(front.rho, area[c.row]))
    iso = []
    for entry, values in sorted(limits.items()):
        value = int(np.clip(int(np.median(values)) + int(rng.integers(-3, 4)), 0, 65534))
        iso.append((*entry, value))
    return iso


# DR21
@cocotb.test()
async def test_rho_alternating_records(dut):
    """Events back to back whose RHO alternates between two levels, a lane zeroed by a CRC error in every
    other event, a missing frame in every fourth and three lanes whose rows are counted before their length,
    header or late verdict in the others, RHO_CAP 10, PU_MODE 1 with an area per row: RHO and G of every
    record and the jets and isolation flags of every event as the model (DR21)."""
    n = 80 if LONG else 24
    rng = np.random.default_rng(seed() * 4099 + 21)
    low, high = noise(rng, 0, 3), noise(rng, 3, 10)
    s = rho_settings(cap=10, pu_mode=1)
    s.rho_jet_area = row_areas(rng, 40, 120)
    s.rho_eg_area = row_areas(rng, 2, 90)
    s.rho_tau_area = row_areas(rng, 2, 90)
    words = [blob_event(rng, high if k % 2 else low, int(rng.integers(2, 6))) for k in range(n)]
    iso = tune_thresholds(rng, [preview(words[k], planned_verdicts(k), s) for k in range(6)], s)
    skews = spread_skews(rng)
    runs = RhoRuns(dut, backpressure=0.1, budget=20000 + EVENT_CLKS * (n + 30))
    result = await runs.run(s, lambda k: words[k], n, lane_frame=alternating_frames(skews), iso=iso)
    tb = runs.sc.tb
    checks = checked(dut, tb, result)

    exps = events(result)
    require(len(exps) >= n - 10, f"{len(exps)} of {n} sent events decided")
    offsets = {exp.phase0 - runs.sc.phase0(k) for k, exp in exps.items()}
    require(offsets == {lock_skew(skews)}, f"phase 0 {sorted(offsets)} clocks after the nominal header")
    low_rho, high_rho = require_levels(exps, lambda k: k % 2, "even against odd events")
    dut._log.info(f"RHO of the even events {[r / RHO_ONE for r in low_rho]}, odd {[r / RHO_ONE for r in high_rho]}")
    for k, exp in exps.items():
        require(list(exp.verdicts) == planned_verdicts(k), f"event {k}: verdicts {exp.verdicts}")
        good = sum(v == towers.GOOD for v in exp.verdicts)
        require(checks.by_sender.get(k, (None, good))[1] == good, f"event {k}: record G")
    listed = [j for exp in exps.values() for j in exp.result.jets if j.valid]
    require(len(listed) >= len(exps), f"{len(listed)} jets in {len(exps)} events")
    terms = {term(exp.front.rho, s.rho_jet_area[j.row]) for exp in exps.values() for j in exp.result.jets if j.valid}
    require(max(terms) > 0, "no jet with a pile-up term")
    flags = [c.iso for exp in exps.values() for kind in (EG, TAU)
             for c in (exp.result.clusters.eg_list if kind == EG else exp.result.clusters.tau_list) if c]
    require(0 < sum(flags) < len(flags), f"{sum(flags)} of {len(flags)} listed candidates isolated")


# DR22
CLUSTER_ROWS = (4, 59)
CLUSTER_PHIS = (8, 32, 56)
DR22_AREAS = {(EG, 4): 160, (EG, 59): 208, (TAU, 4): 112, (TAU, 59): 256}


def place_cluster(t, row, phi, d_eg, d_tau):
    """Seed 300 with its edges, towers in the 5x5 and energy inside the 9x9 alone, every tower above the cap.
    d_eg moves a 5x5 tower (both sums), d_tau a tower outside the 5x5 (tau sum only)."""
    clear_window(t, row, phi)
    for (dr, dp), value in {(0, 0): 300, (0, 1): 120, (1, 0): 90, (-1, 0): 60, (0, -1): 50,
                            (-2, -2): 40 + d_eg, (2, 1): 35, (1, -2): 25, (-2, 2): 20,
                            (3, 0): 200, (0, -3): 150, (-4, 4): 100 + d_tau}.items():
        t.et[row + dr, (phi + dp) % N_PHI] = value


def dr22_plan(rng, s):
    """Words of the two event kinds, the thresholds, and each cluster's (kind, row, phi) -> planned flags at
    the low and high level."""
    base = {0: noise(rng, 0, 3), 1: noise(rng, 4, 10)}
    verdicts = {0: lane_verdicts(disabled=[OFF_LANE]), 1: lane_verdicts([CRC_LANE], [OFF_LANE])}
    def build(deltas):
        out = {}
        for kind in (0, 1):
            t = towers_from(base[kind])
            for (row, phi), (d_eg, d_tau, _) in deltas.items():
                place_cluster(t, row, phi, d_eg, d_tau)
            out[kind] = t.words()
        return out

    # every cluster tower is above the cap, so the shifts below leave RHO as it is
    plain = build({(row, phi): (0, 0, None) for row in CLUSTER_ROWS for phi in CLUSTER_PHIS})
    rho = {kind: spec_rho(plain[kind], verdicts[kind], s.rho_cap)[0] for kind in (0, 1)}
    for (kind, row), area in DR22_AREAS.items():
        (s.rho_eg_area if kind == EG else s.rho_tau_area)[row] = area
    gap = {key: term(rho[1], area) - term(rho[0], area) for key, area in DR22_AREAS.items()}
    assert min(gap.values()) >= 2, f"term gaps {gap} at RHO {rho}"
    deltas = {}
    for row in CLUSTER_ROWS:
        for phi, case in zip(CLUSTER_PHIS, ("flips", "never", "always")):
            shift = {"flips": 0, "never": 1, "always": None}[case]
            d_eg = -gap[(EG, row)] if shift is None else shift
            d_tau = (-gap[(TAU, row)] if shift is None else shift) - d_eg
            deltas[(row, phi)] = (d_eg, d_tau, case)
    words = build(deltas)
    front, found = preview(words[1], verdicts[1], s)
    assert front.rho == rho[1], (front.rho, rho[1])
    iso = []
    planned = {}
    for row in CLUSTER_ROWS:
        for kind in (EG, TAU):
            area = (s.rho_eg_area if kind == EG else s.rho_tau_area)[row]
            c = candidate_at(found, kind, row, CLUSTER_PHIS[0])
            iso.append((*iso_entry(s, kind, row, c.et), c.iso_sum - term(rho[1], area)))
            for phi in CLUSTER_PHIS:
                case = deltas[(row, phi)][2]
                planned[(kind, row, phi)] = {"flips": (0, 1), "never": (0, 0), "always": (1, 1)}[case]
    assert len({entry[:3] for entry in iso}) == len(iso)
    return words, verdicts, rho, iso, planned


@cocotb.test()
async def test_rho_alternating_isolation(dut):
    """The alternating run with isolation areas above zero: e/gamma and tau candidates in rows 4 and 59 at
    the limit of the high level, one above it and one at the limit of the low level, so that the first
    flips with RHO from event to event, a lane disabled throughout and one with a CRC error in the
    high-level events (DR22)."""
    n = 60 if LONG else 16
    rng = np.random.default_rng(seed() * 6151 + 22)
    s = rho_settings(cap=10, pu_mode=1)
    s.eg_seed_threshold = 250
    s.tau_seed_threshold = 250
    s.rho_jet_area = row_areas(rng, 20, 100)
    words, verdicts, rho, iso, planned = dr22_plan(rng, s)
    dut._log.info(f"RHO {rho[0] / RHO_ONE:.4f} and {rho[1] / RHO_ONE:.4f}, thresholds {iso}")

    def frame(k, lane):
        return LaneFrame(error="crc" if k % 2 and lane == CRC_LANE else None)

    runs = RhoRuns(dut, backpressure=0.1, budget=20000 + EVENT_CLKS * (n + 30))
    result = await runs.run(s, lambda k: words[k % 2], n, lane_frame=frame, enable=enable_mask([OFF_LANE]),
                            iso=iso)
    checked(dut, runs.sc.tb, result)
    exps = events(result)
    require(len(exps) >= n - 10, f"{len(exps)} of {n} sent events decided")
    require_levels(exps, lambda k: k % 2, "low against high level")
    seen = {}
    for k, exp in exps.items():
        require(exp.front.rho == rho[k % 2], f"event {k}: RHO {exp.front.rho}, planned {rho[k % 2]}")
        for (kind, row, phi), flags in planned.items():
            c = listed_at(exp, kind, row, phi)
            require(c is not None, f"event {k}: {KIND_NAMES[kind]} at ({row}, {phi}) not listed")
            require(c.iso == flags[k % 2], f"event {k}: {KIND_NAMES[kind]} at ({row}, {phi}) isolated {c.iso}, "
                                           f"planned {flags[k % 2]}")
            seen.setdefault((kind, row), set()).add((phi, k % 2, c.iso))
    for key, values in sorted(seen.items()):
        require(len(values) == 6, f"{KIND_NAMES[key[0]]} row {key[1]}: cases {sorted(values)}")


# L, THROUGHPUT AND THE RECORD
@cocotb.test()
async def test_rho_latency_and_throughput(dut):
    """Decision 116 clocks after the trailer at the lock and one event every 81 clocks in RHO mode with a
    level that changes from event to event, every record of 60 words back to back with format 4 and its
    own RHO and G, none dropped."""
    n = 120 if LONG else 24
    rng = np.random.default_rng(seed() * 307 + 5)
    s = rho_settings(cap=int(rng.integers(8, 16)), pu_mode=1)
    s.rho_jet_area = row_areas(rng, 30, 140)
    s.rho_eg_area = row_areas(rng, 1, 60)
    s.rho_tau_area = row_areas(rng, 1, 60)
    words = [blob_event(rng, noise(rng, 0, int(rng.integers(0, 16))), int(rng.integers(1, 7))) for _ in range(n)]
    skews = spread_skews(rng)
    runs = RhoRuns(dut, backpressure=0.0, budget=20000 + EVENT_CLKS * (n + 30))
    result = await runs.run(s, lambda k: words[k], n, lane_frame=alternating_frames(skews), record_timing=True)
    tb = runs.sc.tb
    latencies = {dec.cycle - (exp.phase0 + PHASE_TRAILER) for dec, exp in zip(tb.decisions.seen, result.expected)}
    dut._log.info(f"latency from the trailer at the lock over {len(result.expected)} events: {sorted(latencies)}")
    assert latencies == {LATENCY_AT_LOCK}, f"latency {latencies}"
    assert len(split_segments(tb.decisions.seen)) == 1, "decisions not one event apart"
    steps = {b.cycle - a.cycle for a, b in zip(tb.decisions.seen, tb.decisions.seen[1:])}
    assert steps == {EVENT_CLKS}, f"decision spacing {steps}"
    assert not any(result.dropped) and len(tb.records) == len(tb.decisions.seen), "record dropped"
    checks = checked(dut, tb, result)
    rhos = [exp.front.rho for exp in events(result).values()]
    require(len(set(rhos)) >= len(rhos) // 2, f"RHO took {len(set(rhos))} values in {len(rhos)} events")
    require(len(checks.values) >= len(rhos) // 2, "records carried few distinct RHO values")


@cocotb.test()
async def test_rho_two_records_held(dut):
    """The record stream stopped for four events just after a decision in RHO mode, the level alternating:
    no record up to that decision dropped, the next three dropped whole, the drop bit on the first record
    kept after the stop alone, and every record kept with the RHO and G of its own event."""
    n = 24
    rng = np.random.default_rng(seed() * 1409 + 31)
    low, high = noise(rng, 0, 2), noise(rng, 5, 12)
    s = rho_settings(cap=12, pu_mode=1)
    s.rho_jet_area = row_areas(rng, 40, 120)
    s.rho_eg_area = row_areas(rng, 1, 40)
    words = [blob_event(rng, high if k % 2 else low, int(rng.integers(2, 6))) for k in range(n)]
    runs = RhoRuns(dut, backpressure=0.0, budget=20000 + EVENT_CLKS * (n + 30))
    sc = runs.sc
    await sc.start(s)
    tb = sc.tb
    skews = spread_skews(rng)
    sc.send(n, alternating_frames(skews), towers_of=lambda k: words[k])
    await sc.run_at(0, 30)
    while len(tb.decisions.seen) < 4:
        await RisingEdge(dut.clk_i)
    stopped = len(tb.decisions.seen) - 1
    tb.sink.pause = True
    await ClockCycles(dut.clk_i, 4 * EVENT_CLKS)
    tb.sink.pause = False
    await tb.drain()
    result = check_run(tb)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    result.n_sent = n
    dropped = result.dropped
    dut._log.info(f"stream stopped after decision {stopped}; dropped {''.join('x' if d else '.' for d in dropped)}")
    require(not any(dropped[:stopped + 1]) and all(dropped[stopped + 1:stopped + 4]),
            f"decision {stopped} kept and the three after it dropped: {dropped}")
    after = dropped.index(False, stopped + 1)
    kept = sum(1 for d in dropped[:after] if not d)
    require(tb.records[kept][1][0] >> 27 & 1 and not any(w[0] >> 27 & 1 for _, w in tb.records[:kept]),
            "drop bit not on the first record kept after the stop alone")
    checked(dut, tb, result)
    kept_exps = [exp for exp, drop in zip(result.expected, dropped) if not drop]
    around = [(record_rho(tb.records[i][1])[:2], (kept_exps[i].front.rho, kept_exps[i].front.good))
              for i in range(max(0, kept - 2), min(len(kept_exps), kept + 2))]
    require(all(a == b for a, b in around), f"records around the drop carry {around}")
    require(len({r for (r, _), _ in around}) > 1, f"the records around the drop carry one RHO: {around}")


# SETTINGS AT RESET
@cocotb.test()
async def test_rho_reset_values(dut):
    """RHO_CAP 0 gives RHO 0 in word 9 with G still reported: first with every new setting at its reset
    value, then with PU_MODE 1 and every area at or near full scale, where all terms are zero too."""
    n = 14
    rng = np.random.default_rng(seed() * 97 + 1)
    skews = spread_skews(rng)
    runs = RhoRuns(dut, backpressure=0.1, budget=40000 + 2 * EVENT_CLKS * (n + 30))
    words = [blob_event(rng, noise(rng, 2, 12), int(rng.integers(2, 6))) for _ in range(n)]
    at_reset = rho_settings(cap=0, pu_mode=0)
    full = rho_settings(cap=0, pu_mode=1)
    full.rho_jet_area = [0xFFFF - 7 * r for r in range(64)]
    full.rho_eg_area = [0xFFFF] * 64
    full.rho_tau_area = [0x8000 + r for r in range(64)]
    iso = [(kind, eta_bin, et_bin, 0) for kind in (EG, TAU) for eta_bin in range(16) for et_bin in range(16)]
    for s, tables in ((at_reset, ()), (full, iso)):
        result = await runs.run(s, lambda k: words[k], n, enable=enable_mask([OFF_LANE]),
                                lane_frame=lambda k, lane: LaneFrame(skew=skews[lane],
                                                                     error="crc" if k % 2 and lane == CRC_LANE
                                                                     else None), iso=tables)
        tb = runs.sc.tb
        checks = checked(dut, tb, result)
        require(all(r == 0 for r, _ in checks.values), f"RHO values {sorted(checks.values)}")
        goods = {g for _, g in checks.values}
        require({35, 34} <= goods, f"G values {sorted(goods)}")
        for k, exp in events(result).items():
            require(exp.front.rho == 0 and exp.front.good == 35 - k % 2, f"event {k}: model RHO "
                                                                        f"{exp.front.rho} G {exp.front.good}")
        flags = [c.iso for exp in result.expected for c in exp.result.clusters.tau_list if c]
        dut._log.info(f"PU_MODE {s.pu_mode}: {len(flags)} tau entries listed, {sum(flags)} isolated")
        if s is full:
            # with RHO 0 a candidate whose sum is above a zero threshold stays not isolated
            require(len(flags) > sum(flags), "no candidate failed a zero threshold")
        else:
            require(all(flags), "a candidate not isolated under the reset tables")
