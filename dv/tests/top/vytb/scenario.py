import dataclasses
import os

import cocotb
import numpy as np

import vytb
from vymodel import frames, link, towers
from vymodel.mass import m2_code
from vymodel.settings import Settings
from vytb.clock import cycle, watchdog
from vytb.top import (EVENT_CLKS, JITTER_MAX, LOCK_SPAN, N_LANES, N_PHI, N_ROWS, SKEW_MAX, TopBench, assert_clean,
                      check_counters, check_run, nominal_latency)

LONG = vytb.long_run()
SLOT = 5
BCID0 = 3000


def seed():
    return int(os.environ.get("SEED", "1"))


def menu_settings(rng=None):
    """A menu that fires and accepts often, so that decisions carry information."""
    rng = rng or np.random.default_rng(seed())
    s = Settings.default()
    s.seed_threshold = int(rng.integers(1, 40))
    s.zs_threshold = int(rng.integers(0, 60))
    s.cost_base = 200
    s.cost_per_tower = 1
    for bucket in s.bucket:
        bucket.credit = int(rng.integers(500, 5000))
        bucket.depth = 20000
    s.jet_cond[0].et = int(rng.integers(20, 200))
    s.jet_cond[1].et = int(rng.integers(100, 2000))
    s.jet_cond[1].eta_min = 14
    s.jet_cond[1].eta_max = 49
    s.ht_threshold[0] = int(rng.integers(100, 20000))
    s.ht_threshold[1] = int(rng.integers(1000, 200000))
    s.mht2_threshold[0] = int(rng.integers(1, 1 << 30))
    s.window[0].m2_low = m2_code(50, 50, 5, 0)
    s.window[1].m2_low = m2_code(300, 300, 10, 10)
    s.window[1].deta_low = 3
    s.window[1].deta_high = 30
    terms = [
        dict(use_jet=1, jet_sel=0, jet_min=1),
        dict(use_jet=1, jet_sel=1, jet_min=2),
        dict(use_ht=1, ht_sel=0),
        dict(use_ht=1, ht_sel=1, use_mht=1, mht_sel=0),
        dict(use_mass=1, win_sel=0, win_min=1),
        dict(use_mass=1, win_sel=1, win_min=2, use_jet=1, jet_sel=0, jet_min=2),
        dict(use_jet=1, jet_sel=0, jet_min=1, use_veto=1, veto_mask=towers.QF_LANE_ERROR),
        dict(use_veto=1, veto_mask=towers.QF_SATURATED | towers.QF_PARITY),
        dict(use_jet=1, jet_sel=0, jet_min=3, prescale=3 * 256 + 77),
    ]
    for item, fields in zip(s.item, terms):
        for name, value in fields.items():
            setattr(item, name, value)
    s.rule[0].enable = 1
    s.rule[0].max_accepts = 3
    s.rule[0].window = 5
    return s


def hot_settings():
    """menu_settings with a hot-tower monitor that sets a tower's mask bit in the event
    after it fires and releases it in the event after it goes quiet."""
    s = menu_settings()
    s.hot_enable = 1
    s.hot_threshold = 900
    s.hot_rise = 128
    s.hot_fall = 128
    s.hot_mask_level = 128
    s.hot_release_level = 0
    return s


def physics_towers(rng, n_jets=None, noise=8, sat_rate=0.0, parity_rate=0.0):
    et = rng.integers(0, noise + 1, size=(N_ROWS, N_PHI))
    for _ in range(int(rng.integers(1, 10)) if n_jets is None else n_jets):
        r, p = int(rng.integers(0, N_ROWS)), int(rng.integers(0, N_PHI))
        peak = int(rng.integers(30, 1024))
        width = rng.uniform(0.7, 2.5)
        for dr in range(-5, 6):
            for dp in range(-5, 6):
                if 0 <= r + dr < N_ROWS:
                    et[r + dr, (p + dp) % N_PHI] += int(peak * np.exp(-(dr * dr + dp * dp) / (2 * width ** 2)))
    et = np.minimum(et, 1023)
    words = frames.fix_parity(et | (rng.integers(0, 8, size=et.shape) << 10) | (rng.integers(0, 2, size=et.shape) << 13))
    words = words.astype(np.int64)
    sat = rng.random(et.shape) < sat_rate
    words = np.where(sat, frames.fix_parity(words | frames.SAT_BIT), words)
    flip = rng.random(et.shape) < parity_rate
    return (words ^ np.where(flip, frames.PARITY_BIT, 0)).astype(np.uint16)


HOT_A = (10, 20)
HOT_B = (40, 50)


def hot_pair_towers(rng, k):
    """Physics towers with parity errors, saturation and two towers above the hot threshold
    in turn, HOT_A in odd events and HOT_B in even ones."""
    raw = physics_towers(rng, sat_rate=0.002, parity_rate=0.002)
    row, phi = HOT_A if k % 2 else HOT_B
    word = 1000 | (1 << 10)
    raw[row, phi] = word | ((bin(word).count("1") & 1) << 15)
    return raw


def spread_skews(rng=None):
    """Skews 0 to SKEW_MAX over the lanes, each value used several times."""
    skews = [lane % (SKEW_MAX + 1) for lane in range(N_LANES)]
    if rng is not None:
        rng.shuffle(skews)
    return skews


def lock_skew(skews):
    """Skew of the headers that phase 0 falls on when every lane sends clean frames at these skews
    through the search: the latest whose candidate counts more than half the lanes."""
    for skew in sorted(set(skews), reverse=True):
        count = sum(1 for other in skews if skew <= other <= skew + LOCK_SPAN)
        if 2 * count > len(skews):
            return skew
    raise ValueError(f"no skew of {sorted(set(skews))} holds a majority")


# Clocks from the target of run_at to q = 0 of its search, at the most
SEARCH_START_LAG = 12


def first_after_search(sc, run_event, run_phase):
    """First sender event whose headers, at any skew from -JITTER_MAX to SKEW_MAX, all come after
    window B of the search that sc.run_at(run_event, run_phase) starts."""
    q0_latest = sc.phase0(run_event) + run_phase + SEARCH_START_LAG
    window_b_end = link.WINDOW_B + EVENT_CLKS - 1
    k = run_event
    while sc.phase0(k) - JITTER_MAX - q0_latest <= window_b_end:
        k += 1
    return k


def nominal_through_search(sc, run_event, run_phase, lane_frame):
    """lane_frame with every lane moved to skew 0, its nominal header, in the sender events up to
    the end of the search that sc.run_at(run_event, run_phase) starts, so that the lock puts phase 0
    on the nominal header whatever skews the test uses afterwards. Returns the wrapped lane_frame and
    the first event sent as lane_frame gives it. The test must check that the first event decided is
    not earlier than that one."""
    switch = first_after_search(sc, run_event, run_phase)

    def frame(k, lane):
        spec = lane_frame(k, lane)
        return spec if k >= switch else dataclasses.replace(spec, skew=0)
    return frame, switch


class Scenario:
    """One top-level run: reset, configure, schedule frames, set RUN, drain and check."""

    def __init__(self, dut, backpressure=0.3, budget=60000, split_lanes=False):
        self.dut = dut
        self.rng = np.random.default_rng(seed() * 1009 + 11)
        self.tb = TopBench(dut, seed(), backpressure, split_lanes)
        cocotb.start_soon(watchdog(dut.clk_i, budget, "top-level test"))
        self.base = None
        self.n_sent = 0

    async def start(self, settings=None, enable=(1 << N_LANES) - 1, orbit=3564, bcid0=BCID0):
        await self.tb.reset()
        await self.tb.wait_init()
        await self.tb.configure(settings if settings is not None else Settings.default(), slot=SLOT,
                                enable=enable, orbit=orbit)
        self.bcid0 = bcid0
        self.base = cycle() + 30

    def phase0(self, k):
        return self.base + EVENT_CLKS * k

    def send(self, n_events, lane_frame, towers_of=None):
        """lane_frame(k, lane) -> LaneFrame, towers_of(k) -> raw tower words."""
        for k in range(self.n_sent, self.n_sent + n_events):
            raw = towers_of(k) if towers_of else physics_towers(self.rng)
            self.tb.send_event(k, self.phase0(k), (self.bcid0 + 9 * k) % self.tb.orbit, raw,
                               [lane_frame(k, lane) for lane in range(N_LANES)])
        self.n_sent += n_events

    async def run_at(self, event, phase):
        """Set RUN so that the write completes near phase `phase` of sender event `event`."""
        await self.tb.wait_cycle(self.phase0(event) + phase - 6)
        return await self.tb.set_run(1)

    def check_nominal_latency(self, events_after=8):
        """Every decision L clocks after the nominal trailer of its sender event, L the same for the
        whole run and inside the specified range. Events decided after the last frames keep the
        sender's grid, so the map runs events_after events past them."""
        count = self.n_sent + events_after
        headers = {(self.bcid0 + 9 * k) % self.tb.orbit: self.phase0(k) for k in range(count)}
        assert len(headers) == count, "crossing IDs repeat within the run"
        latencies, errors = nominal_latency(self.tb.decisions.seen, headers)
        self.dut._log.info(f"decisions {sorted(set(latencies))} clocks after the nominal trailer")
        for text in errors:
            self.dut._log.error(text)
        assert not errors, f"{len(errors)} latency mismatches"
        return latencies

    async def finish(self, counters=False, **check_args):
        await self.tb.drain()
        result = check_run(self.tb, **check_args)
        if counters and not result.errors:
            result.errors += await check_counters(self.tb, result)
        assert_clean(self.dut, result)
        self.dut._log.info(f"{len(self.tb.decisions.seen)} decisions and {len(self.tb.records)} records "
                           f"match the model, lock at phase-0 cycle {result.lock.first_event}")
        return result
