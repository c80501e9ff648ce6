import cocotb
from cocotb.triggers import RisingEdge

import vytb  # noqa: F401
from vymodel import regs, towers
from vytb.scenario import LONG, Scenario, menu_settings, physics_towers, spread_skews
from vytb.top import EVENT_CLKS, FRAME_WORDS, JITTER_MAX, N_LANES, ON_TIME_EARLY, ON_TIME_LATE, SKEW_MAX, LaneFrame

GOOD = towers.GOOD
LATE = towers.LATE


def expect_verdicts(result, wanted, events=None):
    """wanted(e, lane) gives the verdict the test was built for; the model must agree."""
    for e, exp in enumerate(result.expected[:events]):
        for lane, got in enumerate(exp.verdicts):
            want = wanted(e, exp, lane)
            if want is not None:
                assert got == want, (f"event {e} (bcid {exp.bcid}) lane {lane}: model verdict "
                                     f"{towers.VERDICT_NAMES[got]}, test built for {towers.VERDICT_NAMES[want]}")


TRAILER = FRAME_WORDS - 1    # word index of the trailer
LAST_ROW_WORD = FRAME_WORDS - 2


def sender_index(sc, exp):
    return (exp.phase0 - sc.base + 40) // EVENT_CLKS


# Sender events before SEARCH_END reach the lock search of a RUN set in event 0 (its records end
# at q = 324), so tests that place lanes against phase 0 send them at skew 0 and the lock falls
# on those headers. The planned skews start with SEARCH_END, before the first event decided.
SEARCH_END = 5


def first_decided(sc, result):
    first = sender_index(sc, result.expected[0])
    assert first >= SEARCH_END, f"first event decided is sender event {first}, before the planned skews"
    return first


@cocotb.test()
async def test_skew_limits(dut):
    """Lanes at skew 0 and exactly at the limit of 6 are good, a lane at 7 is late in every event (DR4)."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = [0 if lane % 2 else ON_TIME_LATE for lane in range(N_LANES)]
    skews[7] = ON_TIME_LATE + 1
    sc.send(11, lambda k, lane: LaneFrame(skew=skews[lane] if k >= SEARCH_END else 0))
    tb = sc.tb
    status = await tb.read(regs.STATUS)
    assert status & (regs.STATUS_LOCKED | regs.STATUS_SEARCHING) == 0, f"STATUS {status:#x} before RUN"
    await sc.run_at(0, 20)
    status = await tb.read(regs.STATUS)
    assert status & regs.STATUS_SEARCHING and not status & regs.STATUS_LOCKED, f"STATUS {status:#x} after RUN"
    while not tb.decisions.seen:
        await RisingEdge(dut.clk_i)
    status = await tb.read(regs.STATUS)
    assert status & regs.STATUS_LOCKED and not status & regs.STATUS_SEARCHING, f"STATUS {status:#x} when locked"
    result = await sc.finish()
    first_decided(sc, result)
    expect_verdicts(result, lambda e, exp, lane: (LATE if lane == 7 else GOOD) if sender_index(sc, exp) < 11 else None)


EARLY_MOVE = 9            # first sender event with the early lanes moved


@cocotb.test()
async def test_early_limit(dut):
    """Lanes moved after the lock to 6 clocks before phase 0 are good, and a lane moved to 7
    clocks before it is late in every event, its frames taken as excess of the event before."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    skews[0] = 0
    moved = {3: -ON_TIME_EARLY, 9: -ON_TIME_EARLY, 5: -ON_TIME_EARLY - 1}
    sc.send(13, lambda k, lane: LaneFrame(skew=0 if k < SEARCH_END else
                                          moved.get(lane, skews[lane]) if k >= EARLY_MOVE else skews[lane]))
    await sc.run_at(0, 10)
    result = await sc.finish(counters=True)
    first = first_decided(sc, result)
    assert first < EARLY_MOVE - 1, f"first event decided is sender event {first}, after the lanes moved"

    def wanted(e, exp, lane):
        k = sender_index(sc, exp)
        if k >= 13:
            return None
        return LATE if lane == 5 and k >= EARLY_MOVE else GOOD
    expect_verdicts(result, wanted)


@cocotb.test()
async def test_trailer_deadline(dut):
    """A trailer that arrives by phase 71 completes the frame, one at phase 72 makes the lane late,
    and a gap inside the rows makes the lane late once a row misses its due clock."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    # lane: (skew, word index of a gap, gap length, verdict)
    limit = ON_TIME_LATE
    plan = {3: (limit, TRAILER, 1, LATE), 4: (limit - 1, TRAILER, 1, GOOD),
            5: (0, TRAILER, limit, GOOD), 6: (0, TRAILER, limit + 1, LATE),
            7: (limit, TRAILER, 0, GOOD), 8: (2, 21, limit - 1, LATE), 9: (2, 21, limit - 2, GOOD),
            10: (0, 1, limit, GOOD), 12: (0, LAST_ROW_WORD, limit + 1, LATE)}
    skews = [plan[lane][0] if lane in plan else s for lane, s in enumerate(skews)]
    skews[0] = 0
    sc.send(11, lambda k, lane: LaneFrame(skew=skews[lane], gaps={plan[lane][1]: plan[lane][2]} if lane in plan else None)
            if k >= SEARCH_END else LaneFrame(skew=0))
    await sc.run_at(0, 8)
    result = await sc.finish()
    first_decided(sc, result)
    expect_verdicts(result, lambda e, exp, lane: (plan[lane][3] if lane in plan else GOOD)
                    if sender_index(sc, exp) < 11 else None)


@cocotb.test()
async def test_missing_frames(dut):
    """A lane that never sends is late, a lane that misses one event is good again at the next."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane],
                                          error="missing" if lane == 11 or (lane == 20 and k == 8) else None))
    await sc.run_at(0, 33)
    result = await sc.finish()

    def wanted(e, exp, lane):
        k = sender_index(sc, exp)
        if k >= 12:
            return None
        return LATE if lane == 11 or (lane == 20 and k == 8) else GOOD
    expect_verdicts(result, wanted)
    assert any(sender_index(sc, exp) == 8 for exp in result.expected), "event with the missing frame not decided"


@cocotb.test()
async def test_wrong_crossing_id_mid_run(dut):
    """Lane 3 sends a wrong crossing ID from a point mid-run and has a header error from then on."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane], bcid_offset=9 if lane == 3 and k >= 8 else 0))
    await sc.run_at(0, 50)
    result = await sc.finish()

    def wanted(e, exp, lane):
        k = sender_index(sc, exp)
        if k >= 12:
            return None
        return towers.HEADER if lane == 3 and k >= 8 else GOOD
    expect_verdicts(result, wanted)


ERROR_PLAN = {   # sender event -> {lane: error}
    7: {2: "crc", 9: "marker", 15: "lane", 22: "slot", 30: "short"},
    8: {4: "long", 13: "notlast", 27: "crc", 35: "marker"},
    9: {0: "slot", 14: "short", 18: "long", 33: "lane", 25: "marker_short", 5: "stray"},
}
ERROR_VERDICT = {"crc": towers.CRC, "marker": towers.HEADER, "lane": towers.HEADER, "slot": towers.HEADER,
                 "short": towers.LENGTH, "long": towers.LENGTH, "notlast": towers.LENGTH,
                 "marker_short": towers.LENGTH}


@cocotb.test()
async def test_frame_errors(dut):
    """Every CRC, header and length error kind, with parity errors and saturated towers beside them."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane], error=ERROR_PLAN.get(k, {}).get(lane)),
            towers_of=lambda k: physics_towers(sc.rng, sat_rate=0.002, parity_rate=0.002))
    await sc.run_at(0, 61)
    result = await sc.finish(counters=True)

    def wanted(e, exp, lane):
        k = sender_index(sc, exp)
        if k >= 12:
            return None
        # the frame after a missing tlast, or after a stray word, is lost
        if ERROR_PLAN.get(k - 1, {}).get(lane) in ("notlast", "stray"):
            return LATE
        if ERROR_PLAN.get(k, {}).get(lane) == "stray":
            return GOOD
        if lane in ERROR_PLAN.get(k, {}):
            return ERROR_VERDICT[ERROR_PLAN[k][lane]]
        return GOOD
    expect_verdicts(result, wanted)
    decided = {sender_index(sc, exp) for exp in result.expected}
    assert {7, 8, 9} <= decided, f"error events not all decided: {sorted(decided)}"


RUN_PHASES = list(range(0, 81, 3)) if LONG else [0, 2, SKEW_MAX, SKEW_MAX + 1, 40, 70, 76, 80]


@cocotb.test()
async def test_run_at_every_phase(dut):
    """RUN set at many phases of a skewed event locks with every lane good afterwards (DR1)."""
    sc = Scenario(dut, budget=(4000 if LONG else 2500) * len(RUN_PHASES) + 5000)
    skews = spread_skews(sc.rng)
    for phase in RUN_PHASES:
        sc.tb.clear()
        sc.n_sent = 0
        await sc.start(menu_settings())
        n_sent = 28 if LONG else 10
        sc.send(n_sent, lambda k, lane: LaneFrame(skew=skews[lane]))
        await sc.run_at(1, phase)
        result = await sc.finish()
        expect_verdicts(result, lambda e, exp, lane: GOOD if sender_index(sc, exp) < n_sent else None)
        dut._log.info(f"RUN at phase {phase}: {len(result.expected)} events, all lanes good")


@cocotb.test()
async def test_bad_crc_while_searching(dut):
    """Every lane has a bad CRC in the frames of the first search window, the lock still comes
    from the good frames and every lane is good afterwards."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(13, lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if k in (2, 3) else None))
    await sc.run_at(1, 0)
    result = await sc.finish()
    expect_verdicts(result, lambda e, exp, lane: GOOD if sender_index(sc, exp) < 13 else None)


# LOCK CASES
@cocotb.test()
async def test_lock_with_jitter(dut):
    """Headers jitter by up to 2 clocks around skews 0 to 2 in every event, search included, so
    every lane stays in the 7 clocks from -2 to 4: the lock takes a header inside them and every
    lane is good in every event."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = [lane % (SKEW_MAX - 1) for lane in range(N_LANES)]
    jitter = sc.rng.integers(-JITTER_MAX, JITTER_MAX + 1, size=(20, N_LANES))
    sc.send(16, lambda k, lane: LaneFrame(skew=skews[lane] + int(jitter[k, lane])))
    await sc.run_at(0, 60)
    result = await sc.finish()
    dut._log.info(f"lock count {result.lock.count}, verdicts of the first event "
                  f"{[towers.VERDICT_NAMES[v] for v in result.expected[0].verdicts]}")
    expect_verdicts(result, lambda e, exp, lane: GOOD if sender_index(sc, exp) < 16 else None)
    sc.check_nominal_latency()


@cocotb.test()
async def test_lock_one_lane_far_late(dut):
    """35 lanes at skews 0 to 4 and one enabled lane 40 clocks late: lock, only that lane late (a)."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    skews[17] = 40
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 10)
    result = await sc.finish()
    expect_verdicts(result, lambda e, exp, lane: (LATE if lane == 17 else GOOD)
                    if sender_index(sc, exp) < 11 else None)
    sc.check_nominal_latency()


@cocotb.test()
async def test_lock_earliest_lane_bad_crc(dut):
    """The earliest lane has a CRC error in every frame: lock on the others (b)."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = [1 + lane % SKEW_MAX for lane in range(N_LANES)]
    skews[6] = 0
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if lane == 6 else None))
    await sc.run_at(0, 30)
    result = await sc.finish()
    expect_verdicts(result, lambda e, exp, lane: (towers.CRC if lane == 6 else GOOD)
                    if sender_index(sc, exp) < 12 else None)
    sc.check_nominal_latency()


@cocotb.test()
async def test_lock_first_lane_wrong_crossing_id(dut):
    """Lane 0 arrives first with a wrong crossing ID and a good CRC: the other 35 lanes are good (c)."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = [2 + lane % (SKEW_MAX - 1) for lane in range(N_LANES)]
    skews[0] = 0
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane], bcid_offset=27 if lane == 0 else 0))
    await sc.run_at(0, 75)
    result = await sc.finish()
    expect_verdicts(result, lambda e, exp, lane: (towers.HEADER if lane == 0 else GOOD)
                    if sender_index(sc, exp) < 12 else None)
    sc.check_nominal_latency()


@cocotb.test()
async def test_lock_first_lane_misses_search_frame(dut):
    """Lane 0 at skew 0, the others at 2 to 4, lane 0 misses a frame in the search: lane 0 good later (d)."""
    sc = Scenario(dut)
    await sc.start(menu_settings())
    skews = [2 + lane % (SKEW_MAX - 1) for lane in range(N_LANES)]
    skews[0] = 0
    run_event = 1
    # window A covers q = 81 to 161 of the search, so the second sender event after RUN falls in it
    missing = run_event + 2
    sc.send(12, lambda k, lane: LaneFrame(skew=skews[lane], error="missing" if lane == 0 and k == missing else None))
    t_run = await sc.run_at(run_event, 0)
    dut._log.info(f"RUN at cycle {t_run}, lane 0 frame missing at cycle {sc.phase0(missing)} (q about "
                  f"{sc.phase0(missing) - t_run})")
    result = await sc.finish()
    expect_verdicts(result, lambda e, exp, lane: GOOD if sender_index(sc, exp) < 12 else None)
    sc.check_nominal_latency()


@cocotb.test()
async def test_disabled_lanes_and_orbit(dut):
    """Disabled lanes read as disabled whatever they send, the majority counts enabled lanes only,
    and the crossing ID wraps at a programmed orbit."""
    sc = Scenario(dut)
    disabled = {1, 8, 20, 21, 35}
    enable = sum(1 << lane for lane in range(36) if lane not in disabled)
    await sc.start(menu_settings(), enable=enable, orbit=1000, bcid0=940)
    skews = spread_skews(sc.rng)
    # disabled lanes send frames far off phase or none at all
    sc.send(12, lambda k, lane: LaneFrame(skew=40 if lane in (1, 8) else skews[lane],
                                          error="missing" if lane == 20 else ("crc" if lane == 21 else None)))
    await sc.run_at(0, 44)
    result = await sc.finish()
    expect_verdicts(result, lambda e, exp, lane: (towers.DISABLED if lane in disabled else GOOD)
                    if sender_index(sc, exp) < 12 else None)
    bcids = [exp.bcid for exp in result.expected]
    assert any(b < 60 for b in bcids) and any(b > 900 for b in bcids), f"no orbit wrap in {bcids}"


@cocotb.test()
async def test_no_lane_enabled(dut):
    """With every lane disabled the first period starts at q = 405 with crossing ID 0, events run
    zeroed."""
    sc = Scenario(dut)
    await sc.start(menu_settings(), enable=0)
    skews = spread_skews(sc.rng)
    sc.send(10, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 17)
    result = await sc.finish()
    assert result.lock.first_bcid == 0 and result.lock.count == 0
    expect_verdicts(result, lambda e, exp, lane: towers.DISABLED)
