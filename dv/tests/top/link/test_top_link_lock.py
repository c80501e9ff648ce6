import cocotb

import vytb  # noqa: F401
from test_top_link_search import LATE_KIND, RUN_BUDGET, GridSender, finish, wait_locked
from vymodel import regs, towers
from vytb.clock import cycle, watchdog
from vytb.scenario import seed
from vytb.top import (JITTER_MAX, LATENCY_L_MAX, LATENCY_L_MIN, N_LANES, SKEW_MAX, LaneFrame, TopBench,
                      nominal_latency)

GOOD = towers.GOOD
OUTSIDE_LANES = (0, 17, 35)
MIRROR_CASES = [(0, 5), (0, 10), (35, 5), (35, 10)] + [(17, late) for late in range(5, 11)]
MOVED_SPREAD = 7           # lane l at l mod 7 - 2 after the late lock


def latency_errors(tb, sender, want):
    """L of every decision from the nominal trailer of the slot its crossing ID names, exactly want."""
    headers = {sender.bcid(n): sender.nominal(n) for n in range(sender.slots)}
    found = sorted(set(nominal_latency(tb.decisions.seen, headers)[0]))
    if found != [want]:
        return [f"decisions {found} clocks after the nominal trailer, expected {want}"]
    return []


def marked_lanes(tb, sender):
    """Slots by the set of lanes whose bit is set in the quality word of their record."""
    slot_of_bcid = {sender.bcid(n): n for n in range(sender.slots)}
    out = {}
    for _, words in tb.records:
        n = slot_of_bcid.get((words[0] >> 44) & 0xFFF)
        lanes = tuple(lane for lane in range(N_LANES) if words[1] >> lane & 1)
        if n is not None and lanes:
            out.setdefault(lanes, []).append(n)
    return out


async def outside_lane_lock(dut, tb, lane, search_skew, others_skew, moved_skew, lock_offset, latency):
    """One lock from reset with default settings and RUN once INIT_DONE is set. Until LOCKED reads 1
    lane `lane` sends at search_skew and the other lanes at others_skew from their nominal
    headers, and from then on every lane l at moved_skew(l). Phase 0 must fall lock_offset clocks
    from the nominal header, with L exactly latency. Every frame is clean and the search frames of
    the outside lane lie within 6 clocks of that phase 0, so every lane must be good in every
    event, the first one included."""
    tb.clear()
    await tb.reset()
    await tb.wait_init()
    locked = False

    def lane_frame(n, other):
        if locked:
            return LaneFrame(skew=moved_skew(other))
        return LaneFrame(skew=search_skew if other == lane else others_skew)
    sender = GridSender(tb, tb.rng, cycle() + 30, lane_frame)
    await tb.set_run(1)
    seen = await wait_locked(tb)
    locked = True
    moved = sender.slot_of(seen) + 1
    dut._log.info(f"lane {lane} at {search_skew:+d} and the others at {others_skew:+d} in the search, LOCKED read at "
                  f"clock {seen}, every lane moved from slot {moved}")

    errors = await finish(dut, tb, sender, {}, lock_offset, lambda n, other: GOOD, lambda n: (0, 0))
    for lanes, slots in marked_lanes(tb, sender).items():
        dut._log.info(f"lanes {list(lanes)} marked in the records of slots {slots}")
    late = {other: await tb.read(regs.lane_err(other, LATE_KIND)) for other in range(N_LANES)}
    late = {other: count for other, count in late.items() if count}
    if late:
        dut._log.info(f"late counters by lane: {late}")
    for text in latency_errors(tb, sender, latency):
        dut._log.error(text)
        errors.append(text)
    return errors


async def lock_cases(dut, cases, case_lock):
    tb = TopBench(dut, seed(), backpressure=0.0)
    cocotb.start_soon(watchdog(dut.clk_i, RUN_BUDGET * len(cases), "lock cases"))
    failed = {}
    for case in cases:
        errors = await case_lock(dut, tb, *case)
        if errors:
            failed[case] = len(errors)
    assert not failed, f"mismatches by case: {failed}"


# A LANE EARLIER THAN ITS SPAN DURING THE SEARCH
async def early_lane_lock(dut, tb, lane, lead):
    return await outside_lane_lock(dut, tb, lane, -JITTER_MAX - lead, -JITTER_MAX, lambda other: other % (SKEW_MAX + 1),
                                   -JITTER_MAX, LATENCY_L_MIN)


@cocotb.test()
async def test_lock_early_lane_one_clock(dut):
    """Lanes 0, 17 and 35 in turn send 3 clocks before the nominal header until LOCKED reads 1, the
    other lanes at the jitter limit, then every lane at skew lane mod 5: phase 0 falls on the
    jitter limit, every lane is good in every event and every decision comes 114 clocks after the
    nominal trailer."""
    await lock_cases(dut, [(lane, 1) for lane in OUTSIDE_LANES], early_lane_lock)


@cocotb.test()
async def test_lock_early_lane_six_clocks(dut):
    """As test_lock_early_lane_one_clock with the lane 8 clocks before its nominal header, 6 before
    the jitter limit, where its candidate counts all 36 lanes."""
    await lock_cases(dut, [(lane, 6) for lane in OUTSIDE_LANES], early_lane_lock)


# A LANE LATER THAN ITS SPAN DURING THE SEARCH
async def late_lane_lock(dut, tb, lane, late):
    return await outside_lane_lock(dut, tb, lane, late, SKEW_MAX, lambda other: other % MOVED_SPREAD - JITTER_MAX,
                                   SKEW_MAX, LATENCY_L_MAX)


@cocotb.test()
async def test_lock_late_lane_mirror(dut):
    """Lanes 0 and 35 at 5 and 10 clocks after the nominal header and lane 17 at 5 to 10, one lock
    each, until LOCKED reads 1, the other lanes at the skew limit, then lane l at l mod 7 - 2:
    phase 0 falls on the skew limit, every lane is good in every event and L is 120."""
    await lock_cases(dut, MIRROR_CASES, late_lane_lock)
