import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import vytb  # noqa: F401  (puts the model on the path)
from aligner.alignbench import (ALL_LANES, EVENT_CLKS, JITTER_MAX, N_LANES, SKEW_MAX, AlignBench, random_towers,
                                verdict_text)
from vymodel import towers
from vytb.clock import cycle
from vytb.top import LaneFrame

GOOD = towers.GOOD
ORBIT = 3564
BCID0 = 3500              # crossing ID of the first slot, so that the orbit wraps during the run
SLOTS = 13                # slots sent in each run
ABSENT_LANES = (0, 17, 35)
MIN_EVENTS = 4            # events checked after the lanes settle, in each run


async def start(tb, enable=ALL_LANES, init_done=1):
    tb.set_now(slot_i=0, orbit_i=ORBIT, lane_enable_i=enable, init_done_i=init_done, run_i=0, resync_i=0)
    first = await tb.reset()
    await ClockCycles(tb.dut.clk_i, 2)
    return first


async def wait_locked(tb, budget=1500):
    for _ in range(budget):
        await RisingEdge(tb.dut.clk_i)
        if tb.status.get(cycle() - 1, (0, 0))[0]:
            return cycle() - 1
    raise AssertionError(f"locked_o not high within {budget} clocks")


class Senders:
    """One clean frame per lane and slot, every 81 clocks from the nominal header clock base. Each slot's
    frames are chosen in the clock before the earliest of them can start, from whether locked_o has
    been seen high by then."""

    def __init__(self, tb, base, frame_of):
        self.tb = tb
        self.base = base
        self.frame_of = frame_of      # (lane, locked seen) -> LaneFrame
        self.frames = []              # slot -> LaneFrame of every lane
        self.locked = []              # slot -> locked_o seen before its frames were chosen
        self.raw = []

    def nominal(self, slot):
        return self.base + EVENT_CLKS * slot

    def slot_of(self, phase0):
        return (phase0 - self.base + EVENT_CLKS // 2) // EVENT_CLKS

    def bcid(self, slot):
        return (BCID0 + 9 * slot) % ORBIT

    async def run(self, slots=SLOTS):
        tb = self.tb
        for slot in range(slots):
            await tb.wait_clock(self.nominal(slot) - JITTER_MAX - 1)
            locked = any(tb.status.get(clock, (0, 0))[0] for clock in range(self.base, cycle()))
            lane_frames = [self.frame_of(lane, locked) for lane in range(N_LANES)]
            raw = random_towers(tb.rng)
            tb.send_event(self.nominal(slot), self.bcid(slot), raw, lane_frames)
            self.frames.append(lane_frames)
            self.locked.append(locked)
            self.raw.append(raw)

    def check_events(self, wanted, header_skew):
        """Phase 0, crossing ID and event number of every released event, its towers and the verdicts
        the test was built for. Returns the number of events whose frames were sent after the lock."""
        tb = self.tb
        settled = 0
        for index, exp in enumerate(tb.expected):
            slot = self.slot_of(exp.phase0)
            if exp.phase0 != self.nominal(slot) + header_skew:
                tb.error(f"event {exp.event_num}: phase 0 at {exp.phase0}, expected the headers of slot {slot} "
                         f"at {self.nominal(slot) + header_skew}")
                continue
            if exp.bcid != self.bcid(slot) or exp.event_num != index:
                tb.error(f"event with phase 0 at {exp.phase0}: crossing ID {exp.bcid} and event {exp.event_num}, "
                         f"expected {self.bcid(slot)} and {index}")
            if slot >= len(self.frames):
                continue
            want = wanted(slot)
            if exp.verdicts != want:
                tb.error(f"slot {slot} (phase 0 at {exp.phase0}): model verdicts {verdict_text(exp.verdicts)}, "
                         f"test built for {verdict_text(want)}")
            good = np.array([want[row_lane // 2] == GOOD for row_lane in range(exp.towers.shape[1])])
            if not np.array_equal(exp.towers, np.where(good, self.raw[slot], 0)):
                tb.error(f"slot {slot}: expected towers are not the sent towers of the good lanes")
            settled += self.locked[slot]
        return settled


# JITTER DURING THE SEARCH
@cocotb.test()
async def test_jitter_during_search(dut):
    """Every lane sends its headers JITTER_MAX clocks before the nominal header until locked_o is seen
    high, and from then on at its own static skew of lane mod 5 (0 to SKEW_MAX). The lock puts phase 0 on
    the early headers, so the lanes end up 2 to 6 clocks after it, and every lane is good in every event.
    RUN is written once INIT_DONE is set, with the other controls at their reset values."""
    tb = AlignBench(dut)
    first = await start(tb, init_done=0)
    base = first + 20
    senders = Senders(tb, base, lambda lane, locked: LaneFrame(skew=lane % (SKEW_MAX + 1) if locked else -JITTER_MAX))
    sending = cocotb.start_soon(senders.run())
    offset = int(tb.rng.integers(0, EVENT_CLKS))
    tb.set_at(base + offset, init_done_i=1)
    tb.set_at(base + offset + 3, run_i=1)
    await sending
    tb.set_at(senders.nominal(SLOTS - 1) + 20, run_i=0)
    await tb.wait_idle()
    tb.check_segment(first, cycle())

    settled = senders.check_events(lambda slot: [GOOD] * N_LANES, -JITTER_MAX)
    dut._log.info(f"RUN at {base + offset + 3}, {len(tb.expected)} events, {settled} with the lanes at their skews")
    assert settled >= MIN_EVENTS, f"only {settled} events with the lanes at their static skews"
    tb.finish()


# A LANE ABSENT FROM THE SEARCH
@cocotb.test()
async def test_lane_absent_from_search(dut):
    """One lane sends its headers at the nominal header and the other 35 SKEW_MAX clocks later, with no
    jitter. During the search that lane is either disabled, and enabled again once locked_o is seen
    high, or sends its frames with one CRC bit flipped until then. The lock puts phase 0 on the 35 lanes,
    the lane comes 4 clocks before it, and it is good from its first clean frame on."""
    runs = [(lane, way) for lane in ABSENT_LANES for way in ("disabled", "crc")]
    tb = AlignBench(dut, budget=(EVENT_CLKS * SLOTS + 500) * len(runs) + 2000)
    for absent, way in runs:
        errors = len(tb.errors)
        first = await start(tb, enable=ALL_LANES & ~(1 << absent) if way == "disabled" else ALL_LANES)
        base = first + 20

        def frame_of(lane, locked, absent=absent, way=way):
            if lane != absent:
                return LaneFrame(skew=SKEW_MAX)
            return LaneFrame(skew=0, error="crc" if way == "crc" and not locked else None)

        senders = Senders(tb, base, frame_of)
        sending = cocotb.start_soon(senders.run())
        tb.set_at(base + int(tb.rng.integers(0, EVENT_CLKS)), run_i=1)
        if way == "disabled":
            await wait_locked(tb)
            tb.set_now(lane_enable_i=ALL_LANES)
        await sending
        tb.set_at(senders.nominal(SLOTS - 1) + 20, run_i=0)
        await tb.wait_idle()
        tb.check_segment(first, cycle())

        def wanted(slot, absent=absent, senders=senders):
            crc = senders.frames[slot][absent].error == "crc"
            return [towers.CRC if lane == absent and crc else GOOD for lane in range(N_LANES)]

        settled = senders.check_events(wanted, SKEW_MAX)
        if settled < MIN_EVENTS:
            tb.error(f"lane {absent} {way}: only {settled} events with clean frames after the lock")
        dut._log.info(f"lane {absent} {way} during the search: {len(tb.expected)} events, {settled} after the lock, "
                      f"{'clean' if len(tb.errors) == errors else 'MISMATCH'}")
    tb.finish()
