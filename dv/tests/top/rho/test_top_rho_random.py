import cocotb
import numpy as np

from forward.forward_bench import require
from rho.rho_bench import (AREA_ONE, EG, RHO_ONE, TAU, RhoRuns, checked, events, noise, rho_settings, row_areas,
                           towers_from)
from vymodel.geometry import N_LANES, N_PHI, N_ROWS
from vytb.clock import cycle
from vytb.scenario import LONG, seed, spread_skews
from vytb.top import (EVENT_CLKS, JITTER_MAX, PHASE_DECISION, SKEW_MAX, LaneFrame, assert_clean, check_counters,
                      check_run, commit_bank_options, commit_under_traffic)

ERRORS = ("crc", "marker", "lane", "short", "missing", "notlast")


def random_settings(rng):
    s = rho_settings(cap=int(rng.integers(0, 16)), pu_mode=int(rng.integers(0, 2)))
    s.seed_threshold = int(rng.integers(10, 60))
    s.eg_seed_threshold = int(rng.integers(20, 200))
    s.tau_seed_threshold = int(rng.integers(20, 200))
    s.rho_jet_area = row_areas(rng, 0, 200)
    s.rho_eg_area = row_areas(rng, 0, 120)
    s.rho_tau_area = row_areas(rng, 0, 120)
    for row in rng.choice(N_ROWS, size=8, replace=False):
        s.eta_scale[int(row)] = int(rng.integers(128, 512))
    if rng.random() < 0.5:
        s.hot_enable = 1
        s.hot_threshold = int(rng.integers(600, 1000))
        s.hot_rise = 64
        s.hot_fall = 32
        s.hot_mask_level = 128
        s.hot_release_level = 32
    return s


def random_iso(rng, count):
    out = {}
    for _ in range(count):
        entry = (int(rng.choice([EG, TAU])), int(rng.integers(0, 16)), int(rng.integers(4, 16)))
        pick = rng.random()
        if pick < 0.1:
            value = 65534
        elif pick < 0.2:
            value = 65535
        else:
            value = int(rng.integers(0, 3000))
        out[entry] = value
    return [(*entry, value) for entry, value in sorted(out.items())]


def random_event(rng):
    t = towers_from(noise(rng, 0, int(rng.integers(0, 16))))
    for _ in range(int(rng.integers(1, 8))):
        t.blob(int(rng.integers(0, N_ROWS)), int(rng.integers(0, N_PHI)), int(rng.integers(40, 1023)),
               width=float(rng.uniform(0.5, 2.0)))
    t.had = rng.integers(0, 8, size=t.et.shape)
    t.sat = (rng.random(t.et.shape) < 0.001).astype(np.int64)
    t.bad_parity = rng.random(t.et.shape) < 0.001
    if rng.random() < 0.3:
        t.et[int(rng.integers(4, 60)), int(rng.integers(0, N_PHI))] = 1000
    return t.words()


def random_frames(rng, n):
    skews = spread_skews(rng)
    plan = {}
    for k in range(n):
        for lane in range(N_LANES):
            skew = int(np.clip(skews[lane] + rng.integers(-1, 2), -JITTER_MAX, SKEW_MAX))
            error = str(rng.choice(ERRORS)) if rng.random() < 0.01 else None
            plan[(k, lane)] = LaneFrame(skew=skew, error=error)
    # a missing tlast also loses the next frame, which the model follows
    return lambda k, lane: plan[(k, lane)]


def random_change(rng):
    def change(new):
        new.rho_cap = int(rng.integers(0, 16))
        if rng.random() < 0.5:
            new.pu_mode ^= 1
        for table in (new.rho_jet_area, new.rho_eg_area, new.rho_tau_area):
            for row in rng.choice(N_ROWS, size=int(rng.integers(1, 12)), replace=False):
                table[int(row)] = 0xFFFF if rng.random() < 0.05 else int(rng.integers(0, 200 * AREA_ONE))
        if rng.random() < 0.3:
            new.seed_threshold = int(rng.integers(10, 60))
    return change


@cocotb.test()
async def test_rho_random(dut):
    """Random pile-up levels, jets, saturated, parity-error and hot towers, lane errors and jitter, random
    isolation thresholds, and RHO_CAP, PU_MODE, areas and the seed threshold committed under traffic at 30 %
    backpressure: every decision, record and counter as the model, and RHO and G of every record by the
    plain divide."""
    n = 100 if LONG else 20
    rng = np.random.default_rng(seed() * 7919 + 27)
    s = random_settings(rng)
    iso = random_iso(rng, 40)
    words = [random_event(rng) for _ in range(n)]
    runs = RhoRuns(dut, backpressure=0.3, budget=40000 + EVENT_CLKS * (n + 40))
    sc = runs.sc
    await sc.start(s)
    tb = sc.tb
    for entry in iso:
        await tb.write_iso(*entry)
    sc.base = cycle() + 30
    sc.send(n, random_frames(rng, n), towers_of=lambda k: words[k])
    await sc.run_at(0, int(rng.integers(0, 81)))
    commits = await commit_under_traffic(tb, rng, max(2, n // 10), random_change(rng), 300)
    await tb.drain()
    phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
    options, _ = commit_bank_options(commits, phase0s)
    result = check_run(tb, settings_options=options)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    result.n_sent = n
    checks = checked(dut, tb, result)
    exps = list(events(result).values())
    rhos = sorted({exp.front.rho for exp in exps})
    dut._log.info(f"{len(exps)} events, {len(commits) - 1} commits, RHO from {rhos[0] / RHO_ONE:.4f} to "
                  f"{rhos[-1] / RHO_ONE:.4f} in {len(rhos)} values, {len(checks.values)} (RHO, G) pairs in records")
    require(len(rhos) > len(exps) // 3, f"RHO took {len(rhos)} values in {len(exps)} events")
