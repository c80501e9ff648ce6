import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import vytb  # noqa: F401
from hardening.brokenlanes import BrokenPlan, SpySampler, random_words, summarize
from vymodel import towers
from vytb.scenario import LONG, Scenario, first_after_search, menu_settings, seed, spread_skews
from vytb.top import (EVENT_CLKS, FRAME_WORDS, N_LANES, ON_TIME_EARLY, ON_TIME_LATE, SKEW_MAX, assert_clean,
                      check_counters, check_run)

GOOD = towers.GOOD
LENGTH = towers.LENGTH
HEADER = towers.HEADER
LATE = towers.LATE
FIRST_BROKEN = 8          # the lock takes its first event near sender event 6
REPEATS = 4 if LONG else 1
REPEAT_EVENTS = 8


def without_last(words):
    return [(data, False) for data, _ in words]


def nominal_search_frames(plan, run_phase):
    """Move every clean frame of the events up to the end of the search to its nominal header.

    The cases place their words against the nominal header, which is phase 0 only when the lock
    is taken on nominal headers. Lanes keep their own skews from the returned event on, and the
    first event decided must not come before it."""
    switch = first_after_search(plan.sc, 0, run_phase)
    for lane, lane_plan in enumerate(plan.lanes):
        for k in range(min(switch, plan.n_events)):
            if k not in lane_plan.omitted:
                plan.omit(lane, [k])
                plan.add(lane, plan.phase0(k), plan.frame(k, lane), broken=False, event=k)
    return switch


async def run_plan(dut, name, n_events, build, run_phase=20, first_checked=FIRST_BROKEN):
    """Schedule clean frames with the broken stretches that build() adds, run, and check every
    decision, record, counter and spy capture against the model."""
    sc = Scenario(dut, backpressure=0.2, budget=4000 + EVENT_CLKS * (n_events + 30))
    await sc.start(menu_settings(sc.rng))
    plan = BrokenPlan(sc, n_events, spread_skews(sc.rng))
    build(plan, sc.rng)
    switch = nominal_search_frames(plan, run_phase)
    plan.schedule()
    tb = sc.tb
    await sc.run_at(0, run_phase)

    spy = SpySampler(tb)
    while not tb.decisions.seen:
        await RisingEdge(dut.clk_i)
    spy.start()
    while tb.lanes.pending():
        await RisingEdge(dut.clk_i)
    await spy.halt()

    await tb.drain()
    result = check_run(tb)
    if result.expected:
        first = plan.sender_index(result.expected[0])
        if first < switch:
            result.errors.append(f"stimulus check: first event decided is {first}, before event {switch} where "
                                 f"the lanes leave their nominal headers")
        result.errors += await check_counters(tb, result)
        result.errors += spy.check(result)
        seen, model_errors = plan.check_model(result, first_checked)
        result.errors += model_errors
        summarize(dut, plan, result, seen, spy)
    dut._log.info(f"{name}: {len(tb.decisions.seen)} decisions, {len(tb.records)} records, "
                  f"{len(spy.verdicts)} events captured by the spy")
    assert_clean(dut, result, name)
    return plan, result


def pick_lanes(rng, count, used):
    free = [lane for lane in range(N_LANES) if lane not in used]
    lanes = [int(lane) for lane in rng.choice(free, size=count, replace=False)]
    used.update(lanes)
    return lanes


def starts():
    return [FIRST_BROKEN + REPEAT_EVENTS * r for r in range(REPEATS)]


def event_count(span):
    return FIRST_BROKEN + REPEAT_EVENTS * (REPEATS - 1) + span


@cocotb.test()
async def test_stuck_valid_random_words(dut):
    """tvalid held high with random words on a few lanes while the others carry clean frames."""
    def build(plan, rng):
        used = set()
        for k in starts():
            ended, open_end, late_lane = pick_lanes(rng, 3, used)
            plan.skews[ended] = 0
            plan.skews[open_end] = 0
            plan.skews[late_lane] = ON_TIME_LATE
            p0 = plan.phase0

            # random words from phase 0 of k to phase 70 of k+2, ending on tlast
            plan.omit(ended, range(k, k + 3))
            plan.add(ended, p0(k), random_words(rng, 2 * EVENT_CLKS + 71, ended, plan.tb.slot, 1 / 24, True))
            plan.not_good.update((k + i, ended) for i in range(3))
            plan.expect_verdicts(ended, k + 3, [GOOD])

            # after a good frame, random words without tlast from phase 68 of k to phase 20 of k+2
            plan.omit(open_end, range(k + 1, k + 3))
            plan.add(open_end, p0(k) + 68, random_words(rng, EVENT_CLKS + 34, open_end, plan.tb.slot, 0, False))
            plan.expect_verdicts(open_end, k, [GOOD, LATE, LATE, LATE, GOOD])

            # a lane at the on-time limit with random words from its trailer at phase 71 of k to
            # phase 60 of k+1
            plan.omit(late_lane, [k + 1])
            after = ON_TIME_LATE + FRAME_WORDS
            plan.add(late_lane, p0(k) + after, random_words(rng, EVENT_CLKS + 61 - after, late_lane, plan.tb.slot,
                                                            1 / 8, True))
            plan.expect_verdicts(late_lane, k, [GOOD])
            plan.not_good.add((k + 1, late_lane))
            plan.expect_verdicts(late_lane, k + 2, [GOOD])
    await run_plan(dut, "stuck tvalid", event_count(6), build)


@cocotb.test()
async def test_back_to_back_frames(dut):
    """Well-formed frames sent back to back with no gap, with crossing IDs that run on per frame
    or that follow the event window each header falls in."""
    def build(plan, rng):
        used = set()
        for k in starts():
            running, windowed, far = pick_lanes(rng, 3, used)
            plan.skews[running] = 0
            plan.skews[windowed] = 0
            # four frames from phase 0 of k, the last one ending at phase 20 of k+3
            start = plan.phase0(k)
            for lane in (running, windowed):
                plan.omit(lane, range(k, k + 4))
            for i in range(4):
                at = start + FRAME_WORDS * i
                window = k + (FRAME_WORDS * i + ON_TIME_EARLY) // EVENT_CLKS
                plan.add(running, at, plan.frame(k + i, running))
                plan.add(windowed, at, plan.frame(window, windowed))
            plan.expect_verdicts(running, k, [GOOD, HEADER, HEADER, LATE, GOOD])
            plan.expect_verdicts(windowed, k, [GOOD, LATE, LATE, LATE, GOOD])

            # a longer run at the lane's own skew, judged by the touch rule only
            count = int(rng.integers(6, 11 if LONG else 9))
            first = start + plan.skews[far]
            # the last event whose window holds a word of the run gets no clean frame
            last_event = k + (plan.skews[far] + FRAME_WORDS * count - 1 + ON_TIME_EARLY) // EVENT_CLKS
            plan.omit(far, range(k, last_event + 1))
            for i in range(count):
                at = first + FRAME_WORDS * i
                plan.add(far, at, plan.frame((at - plan.phase0(0) + ON_TIME_EARLY) // EVENT_CLKS, far))
    await run_plan(dut, "back to back", event_count(9), build)


@cocotb.test()
async def test_over_long_frame(dut):
    """Frames far longer than 66 words, one spanning four events, long frames whose word 65
    arrives exactly at phase 71 and at phase 72, and a stalled frame that ends early."""
    def build(plan, rng):
        used = set()
        slot = plan.tb.slot
        for k in starts():
            huge, long_lane, edge, past, stalled = pick_lanes(rng, 5, used)
            for lane, skew in ((huge, 0), (long_lane, 0), (edge, ON_TIME_LATE), (past, ON_TIME_LATE), (stalled, 0)):
                plan.skews[lane] = skew
            p0 = plan.phase0

            # 400 words, tlast on the last one at phase 75 of k+4
            plan.omit(huge, range(k, k + 5))
            words = without_last(plan.frame(k, huge)) + random_words(rng, 400 - FRAME_WORDS, huge, slot, 0, True)
            plan.add(huge, p0(k), words)
            plan.expect_verdicts(huge, k, [LENGTH, LATE, LATE, LATE, LATE, GOOD])

            # 100 words, so the next frame goes out late
            plan.omit(long_lane, [k])
            words = without_last(plan.frame(k, long_lane)) + random_words(rng, 100 - FRAME_WORDS, long_lane, slot, 0,
                                                                          True)
            plan.add(long_lane, p0(k), words)
            plan.expect_verdicts(long_lane, k, [LENGTH, LATE, GOOD])

            # 70 words at the on-time limit: word 65 at phase 71 shows the length error in time
            plan.omit(edge, [k])
            words = without_last(plan.frame(k, edge)) + random_words(rng, 70 - FRAME_WORDS, edge, slot, 0, True)
            plan.add(edge, p0(k) + ON_TIME_LATE, words)
            plan.expect_verdicts(edge, k, [LENGTH, GOOD])

            # the same one clock later: word 65 at phase 72 is past the deadline, so late
            plan.omit(past, [k])
            words = without_last(plan.frame(k, past)) + random_words(rng, 70 - FRAME_WORDS, past, slot, 0, True)
            plan.add(past, p0(k) + ON_TIME_LATE + 1, words)
            plan.expect_verdicts(past, k, [LATE, GOOD])

            # row 9 late after a stall, then tlast on word 40 at phase 60: length wins over late
            plan.omit(stalled, [k])
            words = plan.frame(k, stalled)[:41]
            words[-1] = (words[-1][0], True)
            plan.add(stalled, p0(k), words[:10])
            plan.add(stalled, p0(k) + 30, words[10:])
            plan.expect_verdicts(stalled, k, [LENGTH, GOOD])
    await run_plan(dut, "over-long frame", event_count(7), build)


@cocotb.test()
async def test_two_frames_in_one_event(dut):
    """Two frames in one event window: a repeated frame, the next event's frame sent early, a
    short frame followed by a good one, a frame one clock too early for its own window, and a lone
    word with tlast just inside and just outside the window."""
    def build(plan, rng):
        used = set()
        for k in starts():
            repeat, early, short, too_early, stray_in, stray_out = pick_lanes(rng, 6, used)
            for lane in (repeat, early, short, too_early, stray_in, stray_out):
                plan.skews[lane] = 0
            p0 = plan.phase0

            # the frame of k again right behind it, which pushes the next four frames back, each
            # by 15 clocks less than the one before, since the gap between frames is 15 clocks, so
            # the frame of k+4 comes 6 clocks late and is still on time
            plan.add(repeat, p0(k) + FRAME_WORDS, plan.frame(k, repeat))
            plan.expect_verdicts(repeat, k, [GOOD, LATE, LATE, LATE, GOOD, GOOD])

            # the frame of k+1 right behind the frame of k, none in the window of k+1
            plan.omit(early, [k + 1])
            plan.add(early, p0(k) + FRAME_WORDS, plan.frame(k + 1, early))
            plan.expect_verdicts(early, k, [GOOD, LATE, GOOD])

            # a short frame, then the whole frame of k from phase 11
            plan.omit(short, [k])
            words = plan.frame(k, short)[:11]
            words[-1] = (words[-1][0], True)
            plan.add(short, p0(k), words)
            plan.add(short, p0(k) + 11, plan.frame(k, short))
            plan.expect_verdicts(short, k, [LENGTH, GOOD])

            # the frame of k one clock before phase -6, so it falls in the window of k-1
            plan.omit(too_early, [k])
            plan.add(too_early, p0(k) - ON_TIME_EARLY - 1, plan.frame(k, too_early))
            plan.expect_verdicts(too_early, k - 1, [GOOD, LATE, GOOD])

            # a lone word with tlast is a frame of one word: at phase -6 it is the event's frame,
            # at phase -7 an excess frame of the event before
            plan.add(stray_in, p0(k) - ON_TIME_EARLY, [(0x0BAD0BAD, True)])
            plan.expect_verdicts(stray_in, k - 1, [GOOD, LENGTH, GOOD])
            plan.add(stray_out, p0(k) - ON_TIME_EARLY - 1, [(0x0BAD0BAD, True)])
            plan.expect_verdicts(stray_out, k - 1, [GOOD, GOOD, GOOD])
    await run_plan(dut, "two frames", event_count(6), build)


@cocotb.test()
async def test_missing_tlast_many_words(dut):
    """tlast dropped on three frames in a row, and a frame that runs on for 250 words and stops
    without tlast: the first clean frame after is lost, the next one is good."""
    def build(plan, rng):
        used = set()
        slot = plan.tb.slot
        for k in starts():
            dropped, stopped = pick_lanes(rng, 2, used)
            plan.skews[dropped] = 0
            plan.skews[stopped] = 0
            p0 = plan.phase0

            plan.omit(dropped, range(k, k + 3))
            for i in range(3):
                plan.add(dropped, p0(k + i), without_last(plan.frame(k + i, dropped)))
            plan.expect_verdicts(dropped, k, [LENGTH, LATE, LATE, LATE, GOOD])

            plan.omit(stopped, range(k, k + 4))
            words = without_last(plan.frame(k, stopped)) + random_words(rng, 250 - FRAME_WORDS, stopped, slot, 0,
                                                                        False)
            plan.add(stopped, p0(k), words)
            plan.expect_verdicts(stopped, k, [LENGTH, LATE, LATE, LATE, LATE, GOOD])
    await run_plan(dut, "missing tlast", event_count(7), build)


@cocotb.test()
async def test_broken_lanes_during_search(dut):
    """One lane with random words and one with well-formed frames back to back through the whole
    lock search and a few events after it: the lock comes from the other 34 lanes."""
    span = 14 if LONG else 10

    def build(plan, rng):
        stuck, fast = pick_lanes(rng, 2, set())
        plan.skews[stuck] = 0
        plan.omit(stuck, range(span))
        plan.add(stuck, plan.phase0(0), random_words(rng, EVENT_CLKS * (span - 1) + 71, stuck, plan.tb.slot,
                                                     1 / 30, True, bcid=plan.bcid(5)))
        plan.expect_verdicts(stuck, span, [GOOD])

        plan.skews[fast] = 0
        count = (EVENT_CLKS * span - ON_TIME_EARLY - 1) // FRAME_WORDS
        plan.omit(fast, range(span))
        for i in range(count):
            at = plan.phase0(0) + FRAME_WORDS * i
            plan.add(fast, at, plan.frame((FRAME_WORDS * i + ON_TIME_EARLY) // EVENT_CLKS, fast))
        plan.expect_verdicts(fast, span, [GOOD])
    await run_plan(dut, "broken lanes during the search", span + 3, build, first_checked=7)


CASES = ("random", "back_to_back", "over_long", "two_frames", "missing_tlast")


@cocotb.test()
async def test_random_broken_lanes(dut):
    """Random broken stretches of every kind on one to three lanes at a time, at random skews,
    with the sender's queued frames going out late behind them."""
    n_broken = 70 if LONG else 16
    tally = {}

    def build(plan, rng):
        skews = [int(s) for s in rng.integers(0, SKEW_MAX + 1, size=N_LANES)]
        plan.skews[:] = skews
        slot = plan.tb.slot
        k = FIRST_BROKEN
        while k < FIRST_BROKEN + n_broken - 4:
            for lane in rng.choice(N_LANES, size=int(rng.integers(1, 4)), replace=False):
                lane = int(lane)
                case = str(rng.choice(CASES))
                tally[case] = tally.get(case, 0) + 1
                at = plan.phase0(k) + int(rng.integers(-ON_TIME_EARLY, EVENT_CLKS))
                if case == "random":
                    words = random_words(rng, int(rng.integers(20, 300)), lane, slot,
                                         float(rng.choice([0, 1 / FRAME_WORDS, 1 / 8])), bool(rng.integers(0, 2)),
                                         bcid=plan.bcid(k + 1) if rng.random() < 0.5 else None)
                elif case == "back_to_back":
                    words = []
                    for i in range(int(rng.integers(2, 6))):
                        words += plan.frame(k + i, lane)
                elif case == "over_long":
                    words = without_last(plan.frame(k, lane))
                    words += random_words(rng, int(rng.integers(1, 350)), lane, slot, 0, True)
                elif case == "two_frames":
                    at = plan.phase0(k) + skews[lane] + FRAME_WORDS + int(rng.integers(0, 20))
                    words = plan.frame(k, lane, bcid=plan.bcid(k + int(rng.integers(0, 2))))
                else:
                    words = []
                    for i in range(int(rng.integers(1, 4))):
                        words += without_last(plan.frame(k + i, lane))
                plan.add(lane, at, words)
            k += int(rng.integers(2, 6))
    plan, _ = await run_plan(dut, "random broken lanes", FIRST_BROKEN + n_broken, build,
                             run_phase=int(np.random.default_rng(seed()).integers(0, 81)))
    dut._log.info(f"broken stretches by kind: {tally}")
