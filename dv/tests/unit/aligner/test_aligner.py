import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import vytb  # noqa: F401  (puts the model on the path)
from aligner.alignbench import (EVENT_CLKS, JITTER_MAX, LONG, N_LANES, N_ROWS, ON_TIME_EARLY, ON_TIME_LATE, PERIOD_LEAD,
                                PHASE_RELEASE, PHASE_VERDICT, PKG, SEARCH_DELAY_MAX, SKEW_MAX, TRAILER_WORD,
                                AlignBench)
from vymodel import link, towers
from vytb.clock import cycle
from vytb.top import LaneFrame

GOOD = towers.GOOD
LATE = towers.LATE
START_MIN = PKG.params["LOCK_START_MIN"]


def spread_skews(rng=None):
    """Skews 0 to SKEW_MAX, each at least twice."""
    skews = [lane % (SKEW_MAX + 1) for lane in range(N_LANES)]
    if rng is not None:
        rng.shuffle(skews)
        skews = [int(s) for s in skews]
    return skews


async def start(tb, slot=0, orbit=3564, enable=(1 << N_LANES) - 1, init_done=1):
    tb.set_now(slot_i=slot, orbit_i=orbit, lane_enable_i=enable, init_done_i=init_done, run_i=0, resync_i=0)
    first = await tb.reset()
    await ClockCycles(tb.dut.clk_i, 2)
    return first


async def wait_status(tb, index, value, budget):
    for _ in range(budget):
        await RisingEdge(tb.dut.clk_i)
        if tb.status.get(cycle() - 1, (0, 0))[index] == value:
            return cycle() - 1
    raise AssertionError(f"{'searching_o' if index else 'locked_o'} not {value} within {budget} clocks")


async def next_row0(tb, budget=200):
    """Clock of the next row 0 release."""
    for _ in range(budget):
        await RisingEdge(tb.dut.clk_i)
        got = tb.rows.get(cycle() - 1)
        if got and got[0]["first"]:
            return cycle() - 1
    raise AssertionError(f"no row 0 within {budget} clocks")


def sender_event(base, exp):
    return (exp.phase0 - base + 40) // EVENT_CLKS


# LOCK ON THE SENDERS' PHASE 0
# Every lane sends at skew 0 until the lock records close, so that the lock puts phase 0 on
# the senders' phase 0. With RUN set in sender event 0, windows A and B take the headers of
# events 2 and 3, and event 4 comes after window B.
SEARCH_EVENTS = 4


def search_skew(k, skew):
    """Skew of sender event k: 0 during the lock search, the lane's own skew from then on."""
    return skew if k >= SEARCH_EVENTS else 0


def lock_phase(skews):
    """Sender phase of phase 0 for clean lanes at fixed skews, every lane enabled: the latest
    header whose candidate holds a majority."""
    span = PKG.params["LOCK_SPAN"]
    held = [s for s in set(skews) if 2 * sum(s <= t <= s + span for t in skews) > len(skews)]
    assert held and max(held) - min(held) <= EVENT_CLKS // 2, f"test: no clear lock for skews {skews}"
    return max(held)


def assert_after_search(base, tb):
    assert tb.expected, "no event checked"
    k = sender_event(base, tb.expected[0])
    assert k >= SEARCH_EVENTS, f"test: first event checked is sender event {k}, before the skews apply"


# SKEWS, TAG AND QUALITY
@cocotb.test()
async def test_skew_limits_and_tag(dut):
    """Lanes at skew -6, -1, 0 and 6 are good and a lane at 7 is late (DR4). The tag, the quality
    word and the lane statistics follow every event across an orbit wrap and bank changes. One lane
    sends its crossing ID plus ORBIT, which helps the lock but fails the header check, and events
    run with every lane late once the lanes stop."""
    tb = AlignBench(dut)
    first = await start(tb, slot=5, orbit=1000, init_done=0)
    skews = [0 if lane % 2 else ON_TIME_LATE for lane in range(N_LANES)]
    for lane, skew in ((3, -ON_TIME_EARLY), (9, -ON_TIME_EARLY), (7, -1), (5, ON_TIME_LATE + 1),
                       (11, ON_TIME_LATE + 1)):
        skews[lane] = skew
    base = first + 20
    count = 16 if LONG else 13
    tb.send(base, 900, count, lambda k, lane: LaneFrame(skew=search_skew(k, skews[lane]),
                                                        error="bcid_orbit" if lane == 20 else None))
    for k in range(count + 2):
        tb.set_at(base + EVENT_CLKS * k + 30, active_bank_i=int(tb.rng.integers(0, 2)))

    # RUN without INIT_DONE must not search
    tb.set_at(base + 10, run_i=1)
    await tb.wait_clock(base + 60)
    assert not any(s for c, (_, s) in tb.status.items() if c >= first), "search before INIT_DONE"
    tb.set_at(base + 61, init_done_i=1)
    q0 = await wait_status(tb, 1, 1, 20)
    assert q0 - (base + 61) <= SEARCH_DELAY_MAX, f"search {q0 - base - 61} clocks after INIT_DONE"
    dut._log.info(f"searching_o {q0 - base - 61} clocks after INIT_DONE")

    # the lanes stop for the last two events
    tb.set_at(base + EVENT_CLKS * (count + 1) + 20, run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())

    def wanted(exp):
        if sender_event(base, exp) >= count:
            return [LATE] * N_LANES
        return [LATE if skews[lane] > ON_TIME_LATE else towers.HEADER if lane == 20 else GOOD
                for lane in range(N_LANES)]
    tb.expect_verdicts(wanted)
    assert_after_search(base, tb)
    assert any(sender_event(base, exp) == count + 1 for exp in tb.expected), "no event after the lanes stopped"
    wraps = [exp.bcid for exp in tb.expected]
    assert any(b < 100 for b in wraps) and any(b > 900 for b in wraps), f"no orbit wrap in {wraps}"
    assert len({exp.event_num for exp in tb.expected}) >= 5, "too few events"
    tb.finish()


# FRAME ERRORS
ERROR_PLAN = {   # sender event -> {lane: error}
    7: {2: "crc", 9: "marker", 15: "lane", 22: "slot", 30: "short", 12: "bcid", 26: "missing"},
    8: {4: "long", 13: "notlast", 27: "crc", 35: "marker", 1: "late_gap", 19: "bcid"},
    9: {0: "slot", 14: "short", 18: "long", 33: "lane", 25: "marker_short", 5: "stray", 8: "missing"},
    10: {3: "late_notlast", 6: "late_notlast_bcid", 10: "late_trailer", 16: "crc", 21: "long", 28: "early"},
    11: {31: "slot_at_71", 32: "slot_at_72"},
}
ERROR_VERDICT = {"crc": towers.CRC, "marker": towers.HEADER, "lane": towers.HEADER, "slot": towers.HEADER,
                 "bcid": towers.HEADER, "short": towers.LENGTH, "long": towers.LENGTH, "notlast": towers.LENGTH,
                 "marker_short": towers.LENGTH, "missing": LATE, "late_gap": LATE, "stray": GOOD,
                 "late_notlast": LATE, "late_notlast_bcid": towers.HEADER, "late_trailer": LATE, "early": LATE,
                 "slot_at_71": towers.HEADER, "slot_at_72": LATE}
LOSES_NEXT = ("notlast", "stray", "late_notlast", "late_notlast_bcid")
DELAYS_NEXT = ("slot_at_71", "slot_at_72")


def error_frame(skew, error):
    if error == "bcid":
        return LaneFrame(skew=skew, bcid_offset=9)
    if error == "late_gap":
        return LaneFrame(skew=skew, gaps={30: ON_TIME_LATE + 1 - skew})   # row 29 one clock past its due clock
    # Rows on time, the trailer at phase 72, so what it shows comes too late for the verdict.
    if error == "late_notlast":
        return LaneFrame(skew=ON_TIME_LATE, error="notlast", gaps={TRAILER_WORD: 1})
    if error == "late_notlast_bcid":
        return LaneFrame(skew=ON_TIME_LATE, error="notlast", gaps={TRAILER_WORD: 1}, bcid_offset=9)
    if error == "late_trailer":
        return LaneFrame(skew=ON_TIME_LATE, gaps={TRAILER_WORD: 1})
    if error == "early":
        return LaneFrame(skew=-ON_TIME_EARLY - 1)
    # A header seen by phase 71 counts, one at phase 72 comes after the verdicts are formed.
    if error in ("slot_at_71", "slot_at_72"):
        return LaneFrame(skew=int(error[-2:]), error="slot")
    return LaneFrame(skew=skew, error=error)


@cocotb.test()
async def test_frame_errors(dut):
    """Every error kind on its own lane: CRC, marker, lane number, slot, crossing ID, short and long
    frames, a missing tlast, a missing frame, a late row, a stray word after a trailer, a header
    7 clocks early, a wrong header at phase 71 and at phase 72, and a trailer or length error
    that reaches the lane input at phase 72."""
    tb = AlignBench(dut)
    first = await start(tb, slot=9)
    skews = spread_skews(tb.rng)
    skews[0] = 0
    base = first + 20
    count = 14
    tb.send(base, 2000, count,
            lambda k, lane: error_frame(search_skew(k, skews[lane]), ERROR_PLAN.get(k, {}).get(lane)))
    tb.set_at(base + 45, run_i=1)
    tb.set_at(base + EVENT_CLKS * (count - 1) + 20, run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())

    def wanted(exp):
        k = sender_event(base, exp)
        if k >= count:
            return None
        out = []
        for lane in range(N_LANES):
            before = ERROR_PLAN.get(k - 1, {}).get(lane)
            if before in LOSES_NEXT:
                out.append(LATE)   # the frame after a lost tlast or a stray word is lost too
            elif any(ERROR_PLAN.get(j, {}).get(lane) in DELAYS_NEXT for j in range(k)):
                out.append(None)   # later frames of the lane queue behind the late one
            else:
                out.append(ERROR_VERDICT[ERROR_PLAN[k][lane]] if lane in ERROR_PLAN.get(k, {}) else GOOD)
        return out
    tb.expect_verdicts(wanted)
    assert_after_search(base, tb)
    decided = {sender_event(base, exp) for exp in tb.expected}
    assert {7, 8, 9, 10, 11, 12} <= decided, f"error events not all released: {sorted(decided)}"
    tb.finish()


# RUN AT MANY CLOCKS
RUN_OFFSETS = list(range(0, 81, 2)) if LONG else [0, 5, 11, 12, 13, 40, 69, 79]


@cocotb.test()
async def test_run_at_many_clocks(dut):
    """RUN set at many clocks of a skewed event stream locks with every lane good (DR1).
    RUN is cleared after three events and the aligner drains before the next RUN. A first
    search is stopped by RUN clear before it locks."""
    per_run = 26 if LONG else 12  # about 20 events after each lock in the long suite
    tb = AlignBench(dut, budget=(EVENT_CLKS * per_run + 300) * len(RUN_OFFSETS) + 5000)
    first = await start(tb, slot=2)
    skews = spread_skews(tb.rng)
    base = first + 20
    count = per_run * len(RUN_OFFSETS) + 10
    tb.send(base, 100, count, lambda k, lane: LaneFrame(skew=skews[lane]))

    # a search cut short by RUN clear
    tb.set_at(base + 5, run_i=1)
    tb.set_at(base + 205, run_i=0)

    for index, offset in enumerate(RUN_OFFSETS):
        k = per_run * index + 7
        tb.set_at(base + EVENT_CLKS * k + offset, run_i=1)
        tb.set_at(base + EVENT_CLKS * (k + per_run - 3) + 40, run_i=0)
    await tb.wait_clock(base + EVENT_CLKS * count)
    await tb.wait_idle()
    tb.check_segment(first, cycle())
    tb.expect_verdicts(lambda exp: [GOOD] * N_LANES if sender_event(base, exp) < count else None)
    starts = tb.search_starts(first, cycle())
    assert len(starts) == len(RUN_OFFSETS) + 1, f"{len(starts)} searches for {len(RUN_OFFSETS) + 1} RUN writes"
    tb.finish()


# LOCK CASES
LOCK_CASES = {
    "one_lane_far_late": "lane 17 enabled and 40 clocks late",
    "earliest_bad_crc": "the earliest lane has a bad CRC in every frame",
    "first_wrong_crossing_id": "lane 0 comes first with a good CRC and a wrong crossing ID",
    "missing_in_search": "lane 0 comes first and misses the frame in window A",
    "no_majority_first": "no majority in the first search, the search restarts",
    "disabled_lanes": "disabled lanes far off phase, missing or corrupt, majority of enabled lanes",
    "orbit_nine": "ORBIT at its smallest value 9, every event has the same crossing ID",
    "no_lane_enabled": "every lane disabled: period start at q 405, phase 0 at q 409, crossing ID 0",
}


def lock_case(name, rng):
    enable = (1 << N_LANES) - 1
    run_event, offset = 1, int(rng.integers(0, 81))
    if name == "one_lane_far_late":
        skews = spread_skews(rng)
        skews[17] = 40
        frame = lambda k, lane: LaneFrame(skew=skews[lane])
        verdict = lambda k, lane: LATE if lane == 17 else GOOD
    elif name == "earliest_bad_crc":
        skews = [1 + lane % SKEW_MAX for lane in range(N_LANES)]
        skews[6] = 0
        frame = lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if lane == 6 else None)
        verdict = lambda k, lane: towers.CRC if lane == 6 else GOOD
    elif name == "first_wrong_crossing_id":
        skews = [2 + lane % (SKEW_MAX - 1) for lane in range(N_LANES)]
        skews[0] = 0
        frame = lambda k, lane: LaneFrame(skew=skews[lane], bcid_offset=27 if lane == 0 else 0)
        verdict = lambda k, lane: towers.HEADER if lane == 0 else GOOD
    elif name == "missing_in_search":
        skews = [2 + lane % (SKEW_MAX - 1) for lane in range(N_LANES)]
        skews[0] = 0
        offset = -40
        missing = run_event + 1   # q about 120, in window A
        frame = lambda k, lane: LaneFrame(skew=skews[lane], error="missing" if lane == 0 and k == missing else None)
        verdict = lambda k, lane: LATE if lane == 0 and k == missing else GOOD
    elif name == "no_majority_first":
        skews = spread_skews(rng)
        offset = 0
        bad = lambda k, lane: run_event + 1 <= k <= run_event + 3 and lane < 18
        frame = lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if bad(k, lane) else None)
        verdict = lambda k, lane: towers.CRC if bad(k, lane) else GOOD
    elif name == "disabled_lanes":
        off = {1, 8, 20, 21, 35}
        enable = sum(1 << lane for lane in range(N_LANES) if lane not in off)
        skews = spread_skews(rng)
        frame = lambda k, lane: LaneFrame(skew=40 if lane in (1, 8) else skews[lane],
                                          error="missing" if lane == 20 else ("crc" if lane == 21 else None))
        verdict = lambda k, lane: towers.DISABLED if lane in off else GOOD
    elif name == "orbit_nine":
        skews = spread_skews(rng)
        frame = lambda k, lane: LaneFrame(skew=skews[lane])
        verdict = lambda k, lane: GOOD
    else:
        enable = 0
        skews = spread_skews(rng)
        frame = lambda k, lane: LaneFrame(skew=skews[lane])
        verdict = lambda k, lane: towers.DISABLED
    return enable, run_event, offset, frame, verdict


@cocotb.test()
async def test_lock_cases(dut):
    """The lock holds against one far-late lane, an earliest lane with bad CRC, a first lane with a
    wrong crossing ID, a lane that misses a frame during the search, a search without majority,
    disabled lanes and no lane enabled."""
    tb = AlignBench(dut, budget=1500 * len(LOCK_CASES) + 2000)
    for name, text in LOCK_CASES.items():
        enable, run_event, offset, frame, verdict = lock_case(name, tb.rng)
        orbit = 9 if name == "orbit_nine" else 3564
        first = await start(tb, slot=4, enable=enable, orbit=orbit)
        base = first + 20
        count = 14 if name == "no_majority_first" else 10
        tb.send(base, 5 if orbit == 9 else 3500, count, frame)
        tb.set_at(base + EVENT_CLKS * run_event + offset, run_i=1)
        tb.set_at(base + EVENT_CLKS * (count - 1) + 20, run_i=0)
        await tb.wait_idle()
        errors = len(tb.errors)
        tb.check_segment(first, cycle())
        tb.expect_verdicts(lambda exp: [verdict(sender_event(base, exp), lane) for lane in range(N_LANES)]
                           if sender_event(base, exp) < count else None)
        if name == "no_lane_enabled" and tb.expected:
            q0 = tb.search_starts(first, cycle())[0]
            if tb.expected[0].phase0 - q0 != START_MIN + PERIOD_LEAD or tb.expected[0].bcid != 0:
                tb.error(f"no lane enabled: phase 0 at q {tb.expected[0].phase0 - q0} with crossing ID "
                         f"{tb.expected[0].bcid}, expected q {START_MIN + PERIOD_LEAD} and 0")
        dut._log.info(f"lock case {name} ({text}): {len(tb.expected)} events, "
                      f"{'clean' if len(tb.errors) == errors else 'MISMATCH'}")
    tb.finish()


# RUN CLEAR AND RESYNC DURING THE RELEASE
STOP_ROW_AT_START = EVENT_CLKS - PERIOD_LEAD - PHASE_RELEASE   # row released at a period start
STOP_ROWS = list(range(N_ROWS)) if LONG else [0, STOP_ROW_AT_START - 1, STOP_ROW_AT_START, STOP_ROW_AT_START + 1,
                                              31, 55, N_ROWS - 1]


@cocotb.test()
async def test_stop_at_release_rows(dut):
    """RUN clear and RESYNC at release rows of an event: every started event is released exactly
    once, no event starts after the stop, and RESYNC searches again after the last release (DR2)."""
    plan = [(row, kind) for row in STOP_ROWS for kind in ("resync", "clear")]
    tb = AlignBench(dut, budget=1300 * len(plan) + 3000)
    first = await start(tb, slot=1)
    skews = spread_skews(tb.rng)
    base = first + 20
    count = 16 * len(plan) + 8
    tb.send(base, 7, count, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb.set_at(base + 30, run_i=1)
    for row, kind in plan:
        await wait_status(tb, 1, 1, 2000)
        await wait_status(tb, 0, 1, 2000)
        row0 = await next_row0(tb)
        stop = row0 + EVENT_CLKS + row
        if kind == "resync":
            tb.set_at(stop, resync_i=1)
            tb.set_at(stop + 1, resync_i=0)
            await tb.wait_clock(stop + 2)
        else:
            tb.set_at(stop, run_i=0)
            await tb.wait_clock(stop + EVENT_CLKS + 100)
            assert not tb.status[cycle() - 1][1], "searching after RUN clear"
            tb.set_now(run_i=1)
        dut._log.info(f"{kind} at release row {row} (clock {stop})")
    await tb.wait_clock(cycle() + 700)
    tb.set_now(run_i=0)
    await tb.wait_clock(cycle() + 300)
    tb.check_segment(first, cycle())
    tb.expect_verdicts(lambda exp: [GOOD] * N_LANES if sender_event(base, exp) < count else None)
    nums = [exp.event_num for exp in tb.expected]
    assert nums == list(range(len(nums))), f"event numbers {nums}"
    tb.finish()


@cocotb.test()
async def test_run_clear_and_set_again(dut):
    """RUN cleared in the middle of an event and set again before the next period start: the clear
    still stops the events at that period start, and a new search starts once the last release has
    ended."""
    tb = AlignBench(dut)
    first = await start(tb, slot=8)
    skews = spread_skews(tb.rng)
    base = first + 20
    count = 24
    tb.send(base, 300, count, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb.set_at(base + 50, run_i=1)
    await wait_status(tb, 0, 1, 1500)
    row0 = await next_row0(tb)
    phase0 = row0 - PHASE_RELEASE + 2 * EVENT_CLKS
    tb.set_at(phase0 + 10, run_i=0)
    tb.set_at(phase0 + 40, run_i=1)
    dut._log.info(f"RUN clear at phase 10 and set at phase 40 of the event at {phase0}")
    await tb.wait_clock(base + EVENT_CLKS * (count - 1) + 20)
    tb.set_now(run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())
    stopped = [exp for exp in tb.expected if exp.phase0 == phase0 + EVENT_CLKS]
    assert not stopped, "an event started at the period start after the RUN clear"
    assert len(tb.search_starts(first, cycle())) == 2, "no new search after the release of the last event"
    tb.finish()


@cocotb.test()
async def test_stop_at_period_start(dut):
    """RUN clear for one clock at the first period start of a lock, RUN clear for one clock at a later
    period start and RESYNC at a period start, with two lanes whose headers come at phase -6 and so
    leave their receivers at the period start. No event starts at these period starts, and after each
    new lock every lane is good, so no row taken at such a period start is left in a FIFO."""
    tb = AlignBench(dut, budget=9000)
    first = await start(tb, slot=6)
    skews = spread_skews(tb.rng)
    phase = lock_phase(skews)
    skews[4] = skews[9] = phase - ON_TIME_EARLY
    assert lock_phase(skews) == phase, "test: lanes 4 and 9 move the lock"
    base = first + 20
    count = 60
    tb.send(base, 1200, count, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb.set_at(base + 3, run_i=1)
    stops = []

    # first period start of the lock, in ARMED
    q0 = await wait_status(tb, 1, 1, 100)
    period = base + phase - PERIOD_LEAD
    armed = period + EVENT_CLKS * -(-(q0 + START_MIN - period) // EVENT_CLKS)
    tb.set_at(armed, run_i=0)
    tb.set_at(armed + 1, run_i=1)
    stops.append(armed)

    # a later period start of a run, by RUN clear and by RESYNC
    for name in ("run_i", "resync_i"):
        await wait_status(tb, 0, 1, 1500)
        row0 = await next_row0(tb)
        stop = row0 - PHASE_RELEASE - PERIOD_LEAD + 2 * EVENT_CLKS
        tb.set_at(stop, **{name: int(name == "resync_i")})
        tb.set_at(stop + 1, **{name: int(name == "run_i")})
        stops.append(stop)
        await tb.wait_clock(stop + 2)
    await wait_status(tb, 0, 1, 1500)
    await tb.wait_clock(cycle() + 4 * EVENT_CLKS)
    tb.set_now(run_i=0)
    await tb.wait_idle()
    dut._log.info(f"stops at period start clocks {stops}")
    tb.check_segment(first, cycle())
    tb.expect_verdicts(lambda exp: [GOOD] * N_LANES)
    moved = [exp.phase0 for exp in tb.expected if (exp.phase0 - base - phase) % EVENT_CLKS]
    assert not moved, f"test: phase 0 at {moved}, not at phase {phase} of the senders"
    started = [exp.phase0 for exp in tb.expected if exp.phase0 - PERIOD_LEAD in stops]
    assert not started, f"events started at the stop clocks {started}"
    assert len(tb.search_starts(first, cycle())) == 4, "not one search after each stop"
    assert len(tb.expected) >= 8, f"only {len(tb.expected)} events checked"
    tb.finish()


# RESET
@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in the middle of a release loses the events in flight. Every lane starts a frame in the
    first clock after the reset, the aligner stays idle until RUN, then locks with event numbers from 0."""
    tb = AlignBench(dut)
    first = await start(tb, slot=6)
    skews = spread_skews(tb.rng)
    base = first + 20
    tb.send(base, 40, 12, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb.set_at(base + 70, run_i=1)
    await wait_status(tb, 0, 1, 1500)
    while not any(c > cycle() - 60 and tb.rows[c][0]["row"] == 20 for c in tb.rows):
        await RisingEdge(dut.clk_i)
    tb.set_now(run_i=0)
    cut = cycle() + 1
    first_after = await tb.reset(clocks=4)
    tb.check_segment(first, cut)
    before = tb.checked_events

    # every lane starts in the first clock after the reset
    skews_after = [0] * N_LANES
    tb.send(first_after, 1234, 11, lambda k, lane: LaneFrame(skew=skews_after[lane] if k == 0 else skews[lane]))
    await tb.wait_clock(first_after + 150)
    quiet = [c for c in range(first_after, cycle()) if any(tb.status.get(c, (1, 1))) or c in tb.rows]
    assert not quiet, f"aligner not idle after reset at clocks {quiet[:5]}"
    tb.set_now(run_i=1)
    tb.set_at(first_after + EVENT_CLKS * 10 + 20, run_i=0)
    await tb.wait_idle()
    tb.check_segment(first_after, cycle())
    tb.expect_verdicts(lambda exp: [GOOD] * N_LANES if sender_event(first_after, exp) < 11 else None)
    assert tb.expected and tb.expected[0].event_num == 0, "event numbers do not restart at reset"
    assert tb.checked_events > before, "no event after the reset"
    beats = sum(1 for lane in tb.taken for b in lane if b[0] == first_after)
    assert beats == N_LANES, f"{beats} lane words taken in the first clock after reset"
    tb.finish()


# RANDOM TRAFFIC
RANDOM_ERRORS = ["crc", "marker", "lane", "slot", "bcid", "short", "long", "notlast", "stray", "missing",
                 "late_gap", "late_notlast", "late_trailer", "skew_late"]


class Feeder:
    """Keeps the lanes fed with events on a fixed grid, two events ahead of the clock."""

    def __init__(self, tb, base, bcid0, error_rate):
        self.tb = tb
        self.base = base
        self.bcid0 = bcid0
        self.error_rate = error_rate
        self.skews = spread_skews(tb.rng)
        self.next_k = 0
        self.running = True

    def frame(self, k, lane):
        rng = self.tb.rng
        if rng.random() < self.error_rate:
            error = RANDOM_ERRORS[int(rng.integers(0, len(RANDOM_ERRORS)))]
            if error == "skew_late":
                return LaneFrame(skew=int(rng.integers(ON_TIME_LATE + 1, ON_TIME_LATE + 9)))
            return error_frame(self.skews[lane], error)
        jitter = int(rng.integers(-JITTER_MAX, JITTER_MAX + 1))
        return LaneFrame(skew=min(SKEW_MAX, max(-JITTER_MAX, self.skews[lane] + jitter)))

    def restart(self, first):
        self.next_k = max(self.next_k, (first - self.base) // EVENT_CLKS + 1)

    async def run(self):
        while self.running:
            while self.base + EVENT_CLKS * self.next_k < cycle() + 2 * EVENT_CLKS:
                k = self.next_k
                self.tb.send(self.base + EVENT_CLKS * k, self.bcid0 + 9 * k, 1, self.frame)
                self.next_k += 1
            await RisingEdge(self.tb.dut.clk_i)


@cocotb.test()
async def test_random_traffic(dut):
    """Random jitter, frame errors, bank changes, RUN clears, RESYNCs and resets against the model."""
    actions = 40 if LONG else 6
    tb = AlignBench(dut, budget=2500 * actions + 5000)
    first = await start(tb, slot=int(tb.rng.integers(0, 16)))
    feeder = Feeder(tb, first + 20, int(tb.rng.integers(0, 3564)), 0.02)
    cocotb.start_soon(feeder.run())
    tb.set_at(first + 20 + int(tb.rng.integers(0, 81)), run_i=1)
    segment = first
    event_num = 0
    for action in range(actions):
        await wait_status(tb, 0, 1, 2500)
        for _ in range(int(tb.rng.integers(1, 6))):
            await ClockCycles(dut.clk_i, int(tb.rng.integers(20, 100)))
            tb.set_now(active_bank_i=int(tb.rng.integers(0, 2)))
        await ClockCycles(dut.clk_i, int(tb.rng.integers(0, EVENT_CLKS)))
        kind = tb.rng.choice(["resync", "clear", "reset"], p=[0.45, 0.45, 0.1])
        if kind == "resync":
            tb.set_now(resync_i=1)
            await RisingEdge(dut.clk_i)
            tb.set_now(resync_i=0)
            await wait_status(tb, 0, 0, 400)
            await wait_status(tb, 1, 1, 400)
        elif kind == "clear":
            tb.set_now(run_i=0)
            await ClockCycles(dut.clk_i, int(tb.rng.integers(5, 400)))
            tb.set_now(run_i=1)
            await wait_status(tb, 1, 1, 400)
        else:
            tb.set_now(run_i=0)
            cut = cycle() + 1
            after = await tb.reset(clocks=int(tb.rng.integers(1, 8)))
            event_num = tb.check_segment(segment, cut, event_num)
            event_num = 0
            segment = after
            feeder.restart(after)
            await ClockCycles(dut.clk_i, int(tb.rng.integers(1, 100)))
            tb.set_now(run_i=1)
        dut._log.info(f"action {action}: {kind} at clock {cycle()}")
    await ClockCycles(dut.clk_i, 400)
    tb.set_now(run_i=0)
    feeder.running = False
    await tb.wait_idle()
    tb.check_segment(segment, cycle(), event_num)
    tb.finish()


# RESYNC DURING A SEARCH
class ResyncSearchBench(AlignBench):
    """AlignBench that also follows searches restarted by RESYNC: a RESYNC while searching_o is
    high restarts the search with q at 0 after the delay of the RUN start of the same run, and
    searching_o must stay high from the pulse to that restart."""

    def resync_restarts(self, start, end):
        return [clock for clock in range(start, end)
                if self.inputs.get(clock, {}).get("resync_i") and self.status.get(clock, (0, 0))[1]]

    def run_delay(self, start, end):
        first = super().search_starts(start, end)[0]
        run_set = max(clock for clock in range(start, first + 1)
                      if not (self.inputs[clock - 1]["run_i"] and self.inputs[clock - 1]["init_done_i"]))
        return first - run_set

    def search_starts(self, start, end):
        starts = super().search_starts(start, end)
        if not starts:
            return starts
        delay = self.run_delay(start, end)
        self.restart_clocks = {pulse + delay: pulse for pulse in self.resync_restarts(start, end)}
        return sorted(set(starts) | set(self.restart_clocks))

    def _check_search_start(self, q0, start, last_release):
        if q0 not in getattr(self, "restart_clocks", {}):
            super()._check_search_start(q0, start, last_release)

    def _check_cancel(self, q0, cancel, rise, end):
        c = self.inputs.get(cancel)
        if c is None or not c["run_i"] or not c["resync_i"]:
            super()._check_cancel(q0, cancel, rise, end)
            return
        restart = next((q for q, pulse in self.restart_clocks.items() if pulse == cancel), None)
        if rise is not None and rise <= restart:
            self.error(f"search from {q0} restarted by RESYNC at {cancel}, but locked_o rises at {rise}")
        low = [clock for clock in range(cancel, restart + 2) if self.status[clock] != (0, 1)]
        if low:
            self.error(f"RESYNC at {cancel} during the search from {q0}: locked/searching "
                       f"{self.status[low[0]]} at clock {low[0]}, searching_o must stay high")
        self.log.info(f"RESYNC at q {cancel - q0} of the search from {q0}, restart at {restart}")


RESYNC_SEARCH_QS = list(range(10, 420, 23)) if LONG else [30, 100, 190, 280, 350]


@cocotb.test()
async def test_resync_during_search(dut):
    """RESYNC at several points of a search (before window A, in A, in B, before the records close
    and after the lock is decided): each restarts it with q at 0, searching_o stays high, and the
    lock, the tags and the rows then follow the last restart."""
    tb = ResyncSearchBench(dut, budget=EVENT_CLKS * 10 * len(RESYNC_SEARCH_QS) + 6000)
    first = await start(tb, slot=3)
    skews = spread_skews(tb.rng)
    base = first + 20
    count = 12 + 6 * len(RESYNC_SEARCH_QS)
    tb.send(base, 2000, count, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb.set_at(base + 23, run_i=1)
    q0 = await wait_status(tb, 1, 1, 100)
    for q in RESYNC_SEARCH_QS:
        pulse = q0 + q
        tb.set_at(pulse, resync_i=1)
        tb.set_at(pulse + 1, resync_i=0)
        await tb.wait_clock(pulse + 2)
        q0 = pulse + tb.run_delay(first, cycle())
    await wait_status(tb, 0, 1, 1500)
    await tb.wait_clock(base + EVENT_CLKS * (count - 2))
    tb.set_now(run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())
    tb.expect_verdicts(lambda exp: [GOOD] * N_LANES if sender_event(base, exp) < count - 2 else None)
    restarts = len(tb.restart_clocks)
    assert restarts == len(RESYNC_SEARCH_QS), f"{restarts} restarts seen for {len(RESYNC_SEARCH_QS)} RESYNC pulses"
    tb.finish()


# LANE ENABLES AND SLOT WHILE LOCKED
async def live_changes(tb, changes, slot_of=None, count=20):
    """Lock with every lane at skew 0, then apply (sender event, phase, control, value) on exact
    clocks to a skewed stream. The bench takes lane_enable_i and slot_i of each event at its phase 74."""
    first = await start(tb, slot=4)
    skews = spread_skews(tb.rng)
    skews = [max(s, 1) for s in skews]
    skews[5] = 0
    base = first + 20
    for k in range(count):
        # frames are built with the slot the senders use for that event
        tb.controls["slot_i"] = slot_of(k) if slot_of else 4
        tb.send(base + EVENT_CLKS * k, (700 + 9 * k) % 3564, 1,
                lambda _, lane: LaneFrame(skew=search_skew(k, skews[lane])))
    tb.controls["slot_i"] = 4
    tb.set_at(base + 30, run_i=1)
    await wait_status(tb, 0, 1, 1500)
    row0 = await next_row0(tb)
    assert (row0 - PHASE_RELEASE - base + 40) // EVENT_CLKS < changes[0][0], "lock too late"
    for k, phase, name, value in changes:
        tb.set_at(base + EVENT_CLKS * k + phase, **{name: value})
    await tb.wait_clock(base + EVENT_CLKS * (count - 1) + 20)
    tb.set_now(run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())
    assert len(tb.search_starts(first, cycle())) == 1, "the lock was not kept"
    assert_after_search(base, tb)
    return base


@cocotb.test()
async def test_enable_while_locked(dut):
    """lane_enable_i changed while locked on exact clocks: at phase 72 of an event it applies to
    that event, at phase 75 to the next one, and every lane off for one event keeps the lock."""
    all_lanes = (1 << N_LANES) - 1
    changes = [
        (8, PHASE_VERDICT - 2, "lane_enable_i", all_lanes & ~(1 << 3)),     # lane 3 off for events 8 and 9
        (9, PHASE_VERDICT + 1, "lane_enable_i", all_lanes & ~(1 << 34)),    # lane 3 back, 34 off from event 10
        (10, PHASE_VERDICT + 2, "lane_enable_i", all_lanes),                # lane 34 back from event 11
        (11, PHASE_VERDICT + 1, "lane_enable_i", 0),                        # every lane off for event 12
        (12, PHASE_VERDICT + 4, "lane_enable_i", all_lanes & ~(1 << 20)),   # lane 20 off for event 13
        (13, PHASE_VERDICT + 6, "lane_enable_i", all_lanes),
    ]
    tb = AlignBench(dut)
    base = await live_changes(tb, changes)

    def wanted(exp):
        k = sender_event(base, exp)
        if not 7 <= k <= 14:
            return None
        off = {8: {3}, 9: {3}, 10: {34}, 12: set(range(N_LANES)), 13: {20}}.get(k, set())
        return [towers.DISABLED if lane in off else GOOD for lane in range(N_LANES)]
    tb.expect_verdicts(wanted)
    tb.finish()


@cocotb.test()
async def test_slot_while_locked(dut):
    """slot_i changed while locked on exact clocks: at phase 40 of the event whose frames first
    carry the new slot, at phase 72 and at phase 75 of an event, and at phase 5, among the
    headers of skewed lanes. Each event takes slot_i at its phase 74 for every lane."""
    changes = [
        (8, 40, "slot_i", 9),                    # the senders use 9 from event 8
        (10, PHASE_VERDICT + 1, "slot_i", 13),   # and 13 from event 11
        (12, PHASE_VERDICT - 2, "slot_i", 4),    # wrong slot for event 12
        (13, 5, "slot_i", 13),                   # right again for event 13, among its headers
    ]
    tb = AlignBench(dut)
    base = await live_changes(tb, changes, slot_of=lambda k: 4 if k < 8 else (9 if k < 11 else 13))

    def wanted(exp):
        k = sender_event(base, exp)
        if not 7 <= k <= 14:
            return None
        return [towers.HEADER if k == 12 else GOOD for _ in range(N_LANES)]
    tb.expect_verdicts(wanted)
    tb.finish()


# SKEW LIMIT AND FRAME STORE
def release_phases(tb):
    """Phases of the first and last row of every released event."""
    phases = set()
    for exp in tb.expected:
        for clock in (exp.phase0 + PHASE_RELEASE, exp.phase0 + PHASE_RELEASE + N_ROWS - 1):
            got = tb.rows.get(clock)
            if got is not None:
                phases.add((got[0]["first"], got[0]["last"], clock - exp.phase0))
    return phases


EARLY, LATEST = -ON_TIME_EARLY, ON_TIME_LATE
SKEW_GROUPS = {   # lane -> (LaneFrame of even events, LaneFrame of odd events, verdict)
    "limit": (LaneFrame(skew=LATEST), LaneFrame(skew=LATEST), GOOD),
    "past_limit": (LaneFrame(skew=LATEST + 1), LaneFrame(skew=LATEST + 1), LATE),
    "early": (LaneFrame(skew=EARLY), LaneFrame(skew=EARLY), GOOD),
    "jitter": (LaneFrame(skew=LATEST), LaneFrame(skew=EARLY), GOOD),
    "jitter_back": (LaneFrame(skew=EARLY), LaneFrame(skew=LATEST), GOOD),
    "row0_due": (LaneFrame(skew=0, gaps={1: LATEST}), LaneFrame(skew=1, gaps={1: LATEST - 1}), GOOD),
    "middle_due": (LaneFrame(skew=0, gaps={32: LATEST}), LaneFrame(skew=2, gaps={40: LATEST - 2}), GOOD),
    "last_due": (LaneFrame(skew=0, gaps={N_ROWS: LATEST}), LaneFrame(skew=EARLY, gaps={N_ROWS: LATEST - EARLY}), GOOD),
    "last_late": (LaneFrame(skew=0, gaps={N_ROWS: LATEST + 1}), LaneFrame(skew=LATEST, gaps={N_ROWS: 1}), LATE),
    "row0_late": (LaneFrame(skew=0, gaps={1: LATEST + 1}), LaneFrame(skew=LATEST, gaps={1: 1}), LATE),
}
# Lanes spread over both limits give no clear majority, so they too send at skew 0 until the
# lock records close (SEARCH_EVENTS).


@cocotb.test()
async def test_skew_limit_every_row(dut):
    """Lanes ON_TIME_LATE clocks late are on time in every row and lanes one clock later are zeroed as
    late, beside lanes ON_TIME_EARLY clocks early, lanes that jump between the two from event to event,
    and lanes whose first, middle or last row reaches its due clock exactly or one clock after it. The
    last row of every event is released at phase PHASE_RELEASE + 63."""
    tb = AlignBench(dut, budget=12000)
    first = await start(tb, slot=7)
    names = list(SKEW_GROUPS)
    group = {lane: names[lane % len(names)] for lane in range(N_LANES)}
    for lane in range(0, 12):
        group[lane] = "limit" if lane % 3 else "early"     # more lanes at both limits
    base = first + 20
    count = 20 if LONG else 12

    def frame(k, lane):
        if k < SEARCH_EVENTS:
            return LaneFrame(skew=0)
        even, odd, _ = SKEW_GROUPS[group[lane]]
        return even if k % 2 == 0 else odd

    tb.send(base, 77, count, frame)
    tb.set_at(base + 12, run_i=1)
    tb.set_at(base + EVENT_CLKS * (count - 1) + 20, run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())
    tb.expect_verdicts(lambda exp: [SKEW_GROUPS[group[lane]][2] for lane in range(N_LANES)]
                       if SEARCH_EVENTS <= sender_event(base, exp) < count else None)
    assert len(tb.expected) >= count - 6, f"only {len(tb.expected)} events released"
    last = PHASE_RELEASE + N_ROWS - 1
    assert last == link.PHASE_LAST_RELEASE, f"test: last release phase {last}, model {link.PHASE_LAST_RELEASE}"
    phases = release_phases(tb)
    assert phases == {(1, 0, PHASE_RELEASE), (0, 1, last)}, f"first and last rows released at {sorted(phases)}"
    tb.finish()


FRAME_STORE_PLAN = ["early", "early", "early", "late", "late", "alternate", "alternate", "alternate", "split",
                    "split", "swap", "swap", "early", "late", "early"]
LOCK_EVENTS = 8   # every lane at skew 0 until the lock, so that phase 0 is the senders' phase 0


@cocotb.test()
async def test_frame_store_reuse(dut):
    """Events back to back with every lane at its earliest (ON_TIME_EARLY early), at its latest (ON_TIME_LATE),
    jumping between the two from event to event, and split between them by lane, so that each row of the
    64-row frame store is written by the next event as close as the limits allow to its release."""
    tb = AlignBench(dut, budget=8000)
    first = await start(tb, slot=11)
    base = first + 20
    plan = ["lock"] * LOCK_EVENTS + FRAME_STORE_PLAN * (3 if LONG else 1)
    early, late = -ON_TIME_EARLY, ON_TIME_LATE

    def skew(k, lane):
        kind = plan[k % len(plan)]
        if kind == "lock":
            return 0
        if kind == "early":
            return early
        if kind == "late":
            return late
        if kind == "alternate":
            return early if k % 2 else late
        if kind == "split":
            return early if lane % 2 else late
        return late if lane % 2 else early

    tb.send(base, 3000, len(plan), lambda k, lane: LaneFrame(skew=skew(k, lane)))
    tb.set_at(base + 40, run_i=1)
    tb.set_at(base + EVENT_CLKS * (len(plan) - 1) + 20, run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())
    tb.expect_verdicts(lambda exp: [GOOD] * N_LANES if sender_event(base, exp) < len(plan) else None)
    kinds = {plan[sender_event(base, exp) % len(plan)] for exp in tb.expected if sender_event(base, exp) < len(plan)}
    assert {"early", "late", "alternate", "split", "swap"} <= kinds, f"test: event kinds released {sorted(kinds)}"
    tb.finish()
