import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import vytb  # noqa: F401
from vymodel import frames, regs, towers
from vytb.clock import cycle
from vytb.scenario import LONG, Scenario, menu_settings, physics_towers, spread_skews
from vytb.top import (EVENT_CLKS, FRAME_WORDS, JITTER_MAX, LATENCY_AT_LOCK, N_LANES, N_PHI, N_ROWS, PHASE_BUSY,
                      PHASE_DECISION, PHASE_TRAILER, RELEASE_ROW0, SKEW_MAX, LaneFrame, assert_clean,
                      check_counter_clear, check_counters, check_run, commit_bank_options,
                      commit_under_traffic)

LAST_ROW = N_ROWS - 1
KINDS = ["crc", "marker", "lane", "slot", "short", "long", "notlast", "missing", "bcid"]


def window_towers(value, sat=False, row=27, phi=0):
    """A full 9x9 window at value, its earlier half one lower so that the centre is the maximum."""
    et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    for dr in range(-4, 5):
        for dp in range(-4, 5):
            earlier = dr < 0 or (dr == 0 and dp < 0)
            if 0 <= row + dr < N_ROWS:
                et[row + dr, (phi + dp) % N_PHI] = value - (earlier and not sat)
    words = frames.fix_parity(et | (np.int64(frames.SAT_BIT) if sat else 0) * (et > 0))
    return words.astype(np.uint16)


class RandomLanes:
    """Skews, jitter, gaps and errors per lane and event, kept inside the specified timing."""

    def __init__(self, rng, skews, error_rate=0.03, gap_rate=0.03, quiet_until=0):
        self.rng = rng
        self.skews = skews
        self.error_rate = error_rate
        self.gap_rate = gap_rate
        self.quiet_until = quiet_until
        self.rest = set()

    def __call__(self, k, lane):
        rng = self.rng
        if (k, lane) in self.rest:
            return LaneFrame(error="missing")
        skew = self.skews[lane]
        if k < self.quiet_until:
            return LaneFrame(skew=skew)
        skew = int(np.clip(skew + rng.integers(-JITTER_MAX, JITTER_MAX + 1), -JITTER_MAX, SKEW_MAX))
        error = None
        if rng.random() < self.error_rate:
            error = str(rng.choice(KINDS))
        gaps = None
        if rng.random() < self.gap_rate and error is None:
            word = int(rng.integers(1, FRAME_WORDS))
            if skew < SKEW_MAX and rng.random() < 0.6:
                gaps = {word: int(rng.integers(1, SKEW_MAX + 1 - skew))}
            else:
                gaps = {word: int(rng.integers(25, 40))}
                self.rest.add((k + 1, lane))
        if error == "bcid":
            return LaneFrame(skew=skew, bcid_offset=int(rng.integers(1, 3564)))
        return LaneFrame(skew=skew, error=error, gaps=gaps)


@cocotb.test()
async def test_latency_every_event(dut):
    """L on every event for clean, corrupt and saturated events, records back to back (DR7): the decision 116
    clocks after the trailer at the lock and L clocks after the nominal trailer, L at most 120 and the same for
    every event."""
    sc = Scenario(dut, backpressure=0.0)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    # the first event decided is about the eighth one sent
    shapes = {
        10: window_towers(1022), 11: window_towers(1023, sat=True), 12: window_towers(1022, row=0, phi=71),
        13: physics_towers(sc.rng, sat_rate=0.01), 14: physics_towers(sc.rng, parity_rate=0.01),
    }
    broken = {11: {3: "crc", 4: "missing"}, 14: {10: "short"}, 15: {11: "marker", 12: "notlast"}}
    sc.send(18, lambda k, lane: LaneFrame(skew=skews[lane], error=broken.get(k, {}).get(lane)),
            towers_of=lambda k: shapes[k] if k in shapes else physics_towers(sc.rng))
    await sc.run_at(0, 40)
    result = await sc.finish()
    latencies = {dec.cycle - (exp.phase0 + PHASE_TRAILER) for dec, exp in zip(sc.tb.decisions.seen, result.expected)}
    dut._log.info(f"latency from the trailer at the lock over {len(result.expected)} events: {sorted(latencies)}")
    assert latencies == {LATENCY_AT_LOCK}, f"latency {latencies}"
    sc.check_nominal_latency()
    assert not any(result.dropped), "record dropped without backpressure"
    flags = [exp.front.quality_flags for exp in result.expected]
    assert any(f & towers.QF_SATURATED for f in flags) and any(f & towers.QF_CRC for f in flags)
    raws = [j.et for exp in result.expected for j in exp.front.candidates]
    assert 41 * 1022 + 40 * 1021 in raws, "the full window did not reach the model as one candidate"


@cocotb.test()
async def test_throughput_back_to_back(dut):
    """Events every 81 clocks with light backpressure: one decision and one record each, none dropped."""
    n = 120 if LONG else 24
    sc = Scenario(dut, backpressure=0.2, budget=2000 + 81 * (n + 20))
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 25)
    result = await sc.finish()
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions"
    assert not any(result.dropped), f"{sum(result.dropped)} records dropped at 20% backpressure"
    assert len(sc.tb.records) == len(sc.tb.decisions.seen)


@cocotb.test()
async def test_record_drops(dut):
    """Heavy backpressure: records dropped whole and flagged in the next record."""
    sc = Scenario(dut, backpressure=0.75, budget=8000)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(20, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 25)
    result = await sc.finish(counters=True)
    dut._log.info(f"{sum(result.dropped)} of {len(result.dropped)} records dropped")
    assert any(result.dropped), "no record dropped at 75% backpressure"


@cocotb.test()
async def test_random_traffic(dut):
    """Random skews, jitter, gaps, frame errors, parity, saturation, DAQ busy and backpressure."""
    n = 300 if LONG else 14
    sc = Scenario(dut, backpressure=0.25, budget=3000 + 81 * (n + 20))
    rng = sc.rng
    await sc.start(menu_settings(rng))
    lanes = RandomLanes(rng, spread_skews(rng), quiet_until=9)
    sc.send(n, lanes, towers_of=lambda k: physics_towers(rng, sat_rate=0.001, parity_rate=0.001)
            if k % 5 else frames.random_towers(rng, sat_rate=0.001))
    busy_changes = []

    async def toggle_busy():
        value = 0
        k = 8
        while k < n:
            k += int(rng.integers(1, 4))
            await sc.tb.wait_cycle(sc.phase0(k) + 40)
            value ^= 1
            dut.daq_busy_i.value = value
            busy_changes.append((cycle(), value))
    cocotb.start_soon(toggle_busy())
    await sc.run_at(0, int(rng.integers(0, 81)))

    def busy_of(decision_cycle):
        value = 0
        for at, v in busy_changes:
            if at <= decision_cycle - 10:
                value = v
        return value
    await sc.finish(busy_of=busy_of, counters=True)
    errors = await check_counter_clear(sc.tb)
    assert not errors, errors[:5]


@cocotb.test()
async def test_thresholds_under_traffic(dut):
    """Settings rewritten and committed under traffic: every event uses one whole set (DR10)."""
    n = 30
    sc = Scenario(dut, backpressure=0.2, budget=3000 + 81 * (n + 20))
    rng = sc.rng
    await sc.start(menu_settings(rng))
    skews = spread_skews(rng)
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 30)
    tb = sc.tb
    commits = [(0, tb.settings.copy())]
    while not tb.decisions.seen:
        await RisingEdge(dut.clk_i)
    p0 = tb.decisions.seen[0].cycle - PHASE_DECISION
    for step in range(4):
        new = menu_settings(np.random.default_rng(rng.integers(1 << 30)))
        new.eta_scale = [int(x) for x in rng.integers(128, 512, size=N_ROWS)]
        for addr, value in regs.settings_writes(new, tb.settings):
            await tb.write(addr, value)
        # let the COMMIT write end away from any release start
        now = cycle()
        k = (now - p0) // EVENT_CLKS + 1
        target = p0 + EVENT_CLKS * k + RELEASE_ROW0 + 30
        await tb.wait_cycle(target - 6)
        done = await tb.write(regs.COMMIT, 1)
        tb.settings = new.copy()
        commits.append((done, new.copy()))
        dut._log.info(f"commit {step + 1} done at cycle {done}")
        await ClockCycles(dut.clk_i, 2 * EVENT_CLKS)

    def options(e):
        release = p0 + EVENT_CLKS * e + RELEASE_ROW0
        chosen = [s for done, s in commits if done < release - 3]
        near = [s for done, s in commits if release - 3 <= done <= release + 3]
        return ([chosen[-1]] if chosen else []) + near
    result = await sc.finish(settings_options=options)
    assert len(commits) == 5


@cocotb.test()
async def test_lanes_through_axi_sources(dut):
    """Clean frames sent by one cocotbext-axi AxiStreamSource per lane through the harness."""
    sc = Scenario(dut, backpressure=0.1, split_lanes=True)
    await sc.start(menu_settings())
    skews = [lane % (SKEW_MAX + 1) for lane in range(N_LANES)]
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 35)
    result = await sc.finish()
    assert all(v == towers.GOOD for exp in result.expected[:4] for v in exp.verdicts)


def _bad_lanes(exp):
    return [lane for lane, verdict in enumerate(exp.verdicts) if verdict != towers.GOOD]


@cocotb.test()
async def test_hot_tower_and_manual_mask(dut):
    """A hot tower and a stuck saturation bit are auto-masked, manual masks written over APB apply,
    and the hot-tower memory read over APB matches the model."""
    sc = Scenario(dut, backpressure=0.1)
    settings = menu_settings()
    settings.hot_enable = 1
    settings.hot_threshold = 600
    settings.hot_rise = 40
    settings.hot_fall = 10
    settings.hot_mask_level = 150
    settings.hot_release_level = 60
    await sc.start(settings)
    tb = sc.tb
    manual = [(3, 0), (3, 71), (30, 40), (LAST_ROW, 33)]
    words = {}
    for row, phi in manual:
        words[(row, phi // 32)] = words.get((row, phi // 32), 0) | 1 << (phi % 32)
    for (row, word), bits in words.items():
        await tb.write(0x2000 + 16 * row + 4 * word, bits)
    hot = [(20, 33), (41, 6)]

    def towers_of(k):
        raw = physics_towers(sc.rng).astype(np.int64)
        raw[20, 33] = frames.make_tower(900)
        raw[41, 6] = frames.make_tower(0, sat=True)
        for row, phi in manual:
            raw[row, phi] = frames.make_tower(700)
        if 16 < k < 22:
            raw[20, 33] = frames.make_tower(3)
        return raw.astype(np.uint16)
    skews = spread_skews(sc.rng)
    sc.send(30, lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if lane == 16 and k == 10 else None),
            towers_of=towers_of)
    await sc.run_at(0, 5)
    # clear the hot memory once the tower is masked, away from any release start
    await tb.wait_cycle(sc.phase0(19) + 30)
    cleared = await tb.write(regs.HOT_CLEAR, 1)
    await tb.drain()

    def with_manual(model):
        for row, phi in manual:
            model.manual[row, phi] = True
        model.hot_clears = [cleared]
    result = check_run(tb, prepare_model=with_manual)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    # stimulus check: the mask writes before the frames must not leave events without their frames
    crc_event = sc.phase0(10)
    last_sent = sc.phase0(sc.n_sent - 1) + EVENT_CLKS // 2
    unsent = [(exp.phase0, _bad_lanes(exp)) for exp in result.expected if exp.phase0 <= last_sent
              and len(_bad_lanes(exp)) > int(abs(exp.phase0 - crc_event) < EVENT_CLKS // 2)]
    assert not unsent, f"events without good frames on every lane (phase 0, lanes): {unsent[:4]}"
    masked = [int(bool(exp.front.quality_flags & towers.QF_AUTO_MASKED)) for exp in result.expected]
    dut._log.info(f"auto-masked flag per event: {masked}")
    assert any(masked), "no event with an auto-masked tower"
    assert "10" in "".join(map(str, masked)), "HOT_CLEAR did not unmask in the model"
    model = result.model
    for row, phi in hot + [(5, 5)]:
        got = await tb.read(0x8000 + 512 * row + 4 * phi)
        exp = int(model.hot.count[row, phi]) | int(model.hot.mask[row, phi]) << 8
        assert got == exp, f"hot memory ({row}, {phi}) reads {got:#x}, model {exp:#x}"
    for (row, word), bits in words.items():
        got = await tb.read(0x2000 + 16 * row + 4 * word)
        assert got == bits, f"mask word ({row}, {word}) reads {got:#x}, wrote {bits:#x}"


@cocotb.test()
async def test_busy_sampling(dut):
    """One-clock busy pulses at phases 175 to 180: busy counts only where it is high in phase 178 of the event,
    three clocks before the decision."""
    sc = Scenario(dut, backpressure=0.0)
    settings = menu_settings()
    for bucket in settings.bucket:
        bucket.credit = 60000
        bucket.depth = 200000
    settings.rule[0].enable = 0
    await sc.start(settings)
    skews = spread_skews(sc.rng)
    sc.send(16, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 12)
    tb = sc.tb
    while not tb.decisions.seen:
        await RisingEdge(dut.clk_i)
    first = tb.decisions.seen[0].cycle - PHASE_DECISION
    pulses = {}
    for e, offset in zip(range(1, 10), [0, -1, 1, 0, -2, 2, 0, -3, 0]):
        pulses[first + EVENT_CLKS * e + PHASE_BUSY + offset] = e
    for at in sorted(pulses):
        await tb.wait_cycle(at)
        dut.daq_busy_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.daq_busy_i.value = 0

    def busy_of(decision_cycle):
        return int(decision_cycle - 3 in pulses)
    result = await sc.finish(busy_of=busy_of)
    vetoed = [e for e, exp in enumerate(result.expected) if exp.result.veto & 1]
    dut._log.info(f"busy vetoes on events {vetoed}")
    assert vetoed, "no event vetoed by busy"



@cocotb.test()
async def test_commit_storm(dut):
    """Commits as fast as the block takes them under traffic: the commit waits while the other bank
    is named by an event in flight, and every event matches one whole settings set (DR10)."""
    n = 40
    sc = Scenario(dut, backpressure=0.1, budget=3000 + 81 * (n + 20))
    rng = sc.rng
    await sc.start(menu_settings(rng))
    skews = spread_skews(rng)
    sc.send(n, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 30)
    tb = sc.tb

    def change(new):
        new.seed_threshold = int(rng.integers(1, 60))
        new.ht_threshold[0] = int(rng.integers(100, 20000))
        new.jet_cond[0].et = int(rng.integers(20, 300))
        new.zs_threshold = int(rng.integers(0, 100))
    commits = await commit_under_traffic(tb, rng, 12, change, 60)
    await tb.drain()
    phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
    options, copies = commit_bank_options(commits, phase0s)
    dut._log.info(f"commit writes done at {[c for c, _ in commits[1:]]}, copies expected at {copies}")
    result = check_run(tb, settings_options=options)
    assert_clean(dut, result)
    used = [next(i for i, (_, s) in enumerate(commits) if s == exp.settings) for exp in result.expected]
    dut._log.info(f"settings set of each event: {used}")
    assert used == sorted(used), "an event went back to an older settings set"
