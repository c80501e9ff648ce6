import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import vytb  # noqa: F401  (puts the model on the path)
from aligner.alignbench import (ALL_LANES, EVENT_CLKS, JITTER_MAX, LONG, N_LANES, PERIOD_LEAD, PHASE_RELEASE, PKG,
                                SKEW_MAX, AlignBench, random_towers, verdict_text)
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


# LOCK RULE AT THE PORTS
START_MIN = PKG.params["LOCK_START_MIN"]
LOCK_SPAN = PKG.params["LOCK_SPAN"]
WINDOW_A = EVENT_CLKS     # q of the first clock of window A
LOCK_Q_MAX = START_MIN + EVENT_CLKS + PERIOD_LEAD - 1   # latest phase 0 of a first event, q 489


async def search_start(tb, budget=200):
    """First clock with searching_o high, q = 0 of the search."""
    for _ in range(budget):
        await RisingEdge(tb.dut.clk_i)
        if tb.status.get(cycle() - 1, (0, 0))[1]:
            return cycle() - 1
    raise AssertionError(f"searching_o not high within {budget} clocks")


class PlacedSenders(Senders):
    """Senders placed against q of the search, with frames that may change from slot to slot.
    frame_of(slot, lane, locked) -> LaneFrame. The frames of a slot are chosen in the clock before
    its earliest header, lead clocks before the nominal one."""

    def __init__(self, tb, base, frame_of, bcid0=BCID0, lead=JITTER_MAX, orbit=ORBIT):
        super().__init__(tb, base, frame_of)
        self.bcid0 = bcid0
        self.lead = lead
        self.orbit = orbit

    def bcid(self, slot):
        return (self.bcid0 + 9 * slot) % self.orbit

    async def run(self, slots=SLOTS):
        tb = self.tb
        for slot in range(slots):
            await tb.wait_clock(self.nominal(slot) - self.lead - 1)
            locked = any(tb.status.get(clock, (0, 0))[0] for clock in range(self.base - self.lead, cycle()))
            lane_frames = [self.frame_of(slot, lane, locked) for lane in range(N_LANES)]
            raw = random_towers(tb.rng)
            tb.send_event(self.nominal(slot), self.bcid(slot), raw, lane_frames)
            self.frames.append(lane_frames)
            self.locked.append(locked)
            self.raw.append(raw)


def run_budget(runs, slots=SLOTS):
    return (EVENT_CLKS * (slots + 3) + 600) * runs + 2000


async def placed_run(tb, frame_of, q_nominal, bcid0=BCID0, lead=JITTER_MAX, enable=ALL_LANES, slots=SLOTS,
                     orbit=ORBIT):
    """One run from reset: RUN, then slot 0 with its nominal header at q = q_nominal of the search."""
    first = await start(tb, enable=enable)
    tb.set_now(orbit_i=orbit)
    tb.set_at(first + 3 + int(tb.rng.integers(0, 20)), run_i=1)
    q0 = await search_start(tb)
    senders = PlacedSenders(tb, q0 + q_nominal, frame_of, bcid0 % orbit, lead, orbit)
    await senders.run(slots)
    tb.set_at(senders.nominal(slots - 1) + 20, run_i=0)
    await tb.wait_idle()
    end = cycle()
    tb.check_segment(first, end)
    return senders, q0, first, end


def random_q_nominal(tb):
    """Nominal header of slot 0 anywhere in window A, so that h falls anywhere in the block."""
    return WINDOW_A + LOCK_SPAN + int(tb.rng.integers(0, EVENT_CLKS))


def check_rows(tb, senders, header_skew, start, end):
    """Hand-worked lock at the ports: row 0 of every release at phase 75 of the slot headers at
    header_skew, under the crossing ID of that slot. Returns the number of releases."""
    releases = 0
    for clock in sorted(c for c in tb.rows if start <= c < end and tb.rows[c][0]["first"]):
        phase0 = clock - PHASE_RELEASE
        slot = senders.slot_of(phase0)
        bcid = tb.rows[clock][0]["tag"]["bcid"]
        if phase0 != senders.nominal(slot) + header_skew or bcid != senders.bcid(slot):
            tb.error(f"row 0 at clock {clock} under crossing ID {bcid}: expected phase 0 at "
                     f"{senders.nominal(slot) + header_skew} (slot {slot}, skew {header_skew:+d}) and crossing ID "
                     f"{senders.bcid(slot)}")
        releases += 1
    return releases


def finish_run(tb, senders, wanted, header_skew, start, end, text, errors):
    settled = senders.check_events(wanted, header_skew)
    releases = check_rows(tb, senders, header_skew, start, end)
    if settled < MIN_EVENTS or releases < MIN_EVENTS:
        tb.error(f"{text}: {settled} events after the lock, {releases} releases seen")
    tb.dut._log.info(f"{text}: phase 0 at skew {header_skew:+d}, {len(tb.expected)} events, {settled} after the "
                     f"lock, {len(tb.errors) - errors or 'no'} mismatches")


def all_good(slot):
    return [GOOD] * N_LANES


# EARLY LANE OUTSIDE ITS SPAN
EARLY_RUNS = ([(d, lane, ORBIT) for d in range(1, LOCK_SPAN + 1) for lane in ABSENT_LANES]
              + [(d, N_LANES - 1, 9) for d in range(1, LOCK_SPAN + 1)]) if LONG else \
    [(1, 5, ORBIT), (6, 30, ORBIT), (3, N_LANES - 1, 9)]


@cocotb.test()
async def test_early_lane_outside_span(dut):
    """During the search one lane X sends its headers D clocks before the jitter limit (D = 1, 3 and 6,
    1 to 6 in the long suite) and the other 35 at the jitter limit. X's candidate counts all 36 lanes, the others' count 35 and
    lie later, so phase 0 falls on the others' headers. Once locked_o is seen every lane moves to its
    static skew of lane mod 5 and is good in every event, the lanes at skew 4 included. In the runs at
    ORBIT 9, where b - 9 equals b, X is lane 35, the last in the scan, and its candidate lies 75 to 80
    clocks after the others', too far to be later."""
    tb = AlignBench(dut, budget=run_budget(len(EARLY_RUNS)))
    for early, x_lane, orbit in EARLY_RUNS:
        errors = len(tb.errors)

        def frame_of(slot, lane, locked, early=early, x_lane=x_lane):
            if locked:
                return LaneFrame(skew=lane % (SKEW_MAX + 1))
            return LaneFrame(skew=-JITTER_MAX - (early if lane == x_lane else 0))

        senders, q0, first, end = await placed_run(tb, frame_of, random_q_nominal(tb), lead=JITTER_MAX + early,
                                                   orbit=orbit)
        finish_run(tb, senders, all_good, -JITTER_MAX, first, end, f"lane {x_lane} {early} early, ORBIT {orbit}",
                   errors)
    tb.finish()


# MAJORITY ACROSS AN 81-CLOCK BLOCK
# q of slot 0's nominal header, skew -> lanes, and the skew of the expected phase 0. With the early
# lanes at h = 80 or 75 the winner at h = 0 has b 9 below theirs.
def lanes_where(test):
    return [lane for lane in range(N_LANES) if test(lane)]


BLOCK_RUNS = {
    "h 80 then 0, winner scanned first": (86, {-1: lanes_where(lambda l: l < 20), -2: lanes_where(lambda l: l >= 20)}),
    "h 80 then 0, winner scanned last": (86, {-2: lanes_where(lambda l: l < 16), -1: lanes_where(lambda l: l >= 16)}),
    "h 75, 78 and 0": (81, {-2: lanes_where(lambda l: l % 3 == 0), 1: [1, 7, 13, 19, 25],
                            SKEW_MAX: lanes_where(lambda l: l % 3 and l not in (1, 7, 13, 19, 25))}),
}
BLOCK_BCID0 = 4           # b of the early lanes, so the winner's b wraps to ORBIT - 5


@cocotb.test()
async def test_majority_across_block(dut):
    """Majority candidates on both sides of an 81-clock block of q: lanes with h = 80 (or 75 and 78)
    and lanes with h = 0, whose b is 9 lower (modulo ORBIT, with a wrap). Both hold a majority. The
    winner is the h = 0 candidate, later although its h is smaller, whichever comes first in the
    scan. Its first period start is at q = 405, so phase 0 of the first event is at q = 409."""
    tb = AlignBench(dut, budget=run_budget(len(BLOCK_RUNS)))
    for name, (q_nominal, groups) in BLOCK_RUNS.items():
        errors = len(tb.errors)
        skew_of = {lane: skew for skew, lanes in groups.items() for lane in lanes}
        assert sorted(skew_of) == list(range(N_LANES))
        winner = max(groups)
        senders, q0, first, end = await placed_run(
            tb, lambda slot, lane, locked, skew_of=skew_of: LaneFrame(skew=skew_of[lane]), q_nominal, BLOCK_BCID0)
        if tb.expected and tb.expected[0].phase0 - q0 != START_MIN + PERIOD_LEAD:
            tb.error(f"{name}: first phase 0 at q {tb.expected[0].phase0 - q0}, expected {START_MIN + PERIOD_LEAD}")
        finish_run(tb, senders, all_good, winner, first, end, name, errors)
    tb.finish()


# MAJORITY EXACTLY MET AND MISSED
SPLIT_SLOT_Q = 250        # first nominal header of the second search's stimulus, past window B


@cocotb.test()
async def test_majority_threshold(dut):
    """19 lanes 4 clocks after 17 others hold a majority and win. 18 lanes 4 clocks after 18 others
    do not, so the lock is on the earlier header. 18 lanes 7 clocks after 18 others give no
    candidate above 18, so the first search fails and a second one, with the late lanes moved to
    skew 4, locks on the earlier header."""
    runs = [("19 of 36 late", 19, 2, False), ("18 of 36 late", 18, 2, False), ("18 and 18 apart", 18, 5, True)]
    slots = SLOTS + 4
    tb = AlignBench(dut, budget=run_budget(len(runs), slots))
    for name, late_count, late_skew, split in runs:
        errors = len(tb.errors)
        late = set(int(lane) for lane in tb.rng.permutation(N_LANES)[:late_count])
        q_nominal = random_q_nominal(tb)
        second = -(-(SPLIT_SLOT_Q - q_nominal) // EVENT_CLKS)   # first slot of the second search

        def frame_of(slot, lane, locked, late=late, late_skew=late_skew, second=second, split=split):
            if lane not in late:
                return LaneFrame(skew=-JITTER_MAX)
            return LaneFrame(skew=SKEW_MAX if split and slot >= second else late_skew)

        senders, q0, first, end = await placed_run(tb, frame_of, q_nominal, slots=slots if split else SLOTS)
        expect = late_skew if 2 * late_count > N_LANES else -JITTER_MAX
        rise = tb.first_locked(q0, end)
        if split and (rise is None or rise - q0 <= LOCK_Q_MAX):
            tb.error(f"{name}: locked_o rises at q {None if rise is None else rise - q0}, expected after a second "
                     f"search (past q {LOCK_Q_MAX})")
        if not split and (rise is None or rise - q0 > LOCK_Q_MAX):
            tb.error(f"{name}: locked_o rises at q {None if rise is None else rise - q0}, expected from the first "
                     f"search")
        finish_run(tb, senders, all_good, expect, first, end, name, errors)
    tb.finish()


# EARLY CANDIDATES THAT COUNT FEWER LANES
WRONG_ID_LANES = (4, 13, 31)
CRC_LANE = 30
CRC_EARLY = 3             # clocks before the jitter limit


@cocotb.test()
async def test_early_candidates_counting_fewer(dut):
    """Three lanes send their headers at the jitter limit with a crossing ID 9 low, so their
    candidate counts only them. 14 lanes come at skew 0 and
    19 at skew 3: the skew 3 candidate holds a majority and wins, the three lanes get the header
    verdict. In a second run lane 30 sends its frames 3 clocks before the jitter limit with a bad
    CRC until the lock, 17 lanes at the jitter limit and 18 at skew 2. Lane 30 has no record but
    takes part, so 18 is no majority and phase 0 falls at the jitter limit, and lane 30 is good
    from its first clean frame on at skew 0."""
    tb = AlignBench(dut, budget=run_budget(2))
    errors = len(tb.errors)
    others = [lane for lane in range(N_LANES) if lane not in WRONG_ID_LANES]
    skew_of = {lane: (0 if index < 14 else 3) for index, lane in enumerate(others)}

    def wrong_id(slot, lane, locked):
        if lane in WRONG_ID_LANES:
            return LaneFrame(skew=-JITTER_MAX, bcid_offset=-9)
        return LaneFrame(skew=skew_of[lane])

    senders, q0, first, end = await placed_run(tb, wrong_id, random_q_nominal(tb))
    finish_run(tb, senders, lambda slot: [towers.HEADER if lane in WRONG_ID_LANES else GOOD for lane in range(N_LANES)],
               3, first, end, "crossing ID 9 low on lanes 4, 13 and 31", errors)

    errors = len(tb.errors)
    early = [lane for lane in range(N_LANES) if lane != CRC_LANE][:17]

    def bad_crc(slot, lane, locked):
        if lane == CRC_LANE:
            return LaneFrame(skew=0) if locked else LaneFrame(skew=-JITTER_MAX - CRC_EARLY, error="crc")
        return LaneFrame(skew=-JITTER_MAX if lane in early else 2)

    senders, q0, first, end = await placed_run(tb, bad_crc, random_q_nominal(tb), lead=JITTER_MAX + CRC_EARLY)

    def wanted(slot, senders=senders):
        crc = senders.frames[slot][CRC_LANE].error == "crc"
        return [towers.CRC if lane == CRC_LANE and crc else GOOD for lane in range(N_LANES)]
    finish_run(tb, senders, wanted, -JITTER_MAX, first, end, f"lane {CRC_LANE} early with a bad CRC", errors)
    tb.finish()


# DISABLED LANES AND THE MAJORITY
DISABLED_RUNS = [   # lanes disabled, lanes at the jitter limit, lanes at skew 4 (the rest)
    ((2, 11, 17, 23, 29, 35), 14),         # 16 of 30 at skew 4
    ((0, 5, 9, 18, 26, 33, 34), 14),       # 15 of 29 at skew 4
    ((0, 5, 9, 18, 26, 33, 34), 15),       # 14 of 29 at skew 4, no majority there
]


@cocotb.test()
async def test_disabled_lanes_set_majority(dut):
    """Disabled lanes send clean frames at skew 0 but take no part. Of the enabled lanes some sit at
    the jitter limit and the rest at skew 4: 16 of 30 and 15 of 29 at skew 4 hold a majority only
    because fewer lanes take part, and win. 14 of 29 do not, so phase 0 falls at the jitter limit."""
    tb = AlignBench(dut, budget=run_budget(len(DISABLED_RUNS)))
    for off, early_count in DISABLED_RUNS:
        errors = len(tb.errors)
        enabled = [lane for lane in range(N_LANES) if lane not in off]
        early = set(enabled[:early_count])
        late_count = len(enabled) - early_count

        def frame_of(slot, lane, locked, off=off, early=early):
            return LaneFrame(skew=0 if lane in off else -JITTER_MAX if lane in early else SKEW_MAX)

        enable = sum(1 << lane for lane in enabled)
        senders, q0, first, end = await placed_run(tb, frame_of, random_q_nominal(tb), enable=enable)
        expect = SKEW_MAX if 2 * late_count > len(enabled) else -JITTER_MAX
        finish_run(tb, senders, lambda slot, off=off: [towers.DISABLED if lane in off else GOOD for lane in range(N_LANES)],
                   expect, first, end, f"{late_count} of {len(enabled)} at skew {SKEW_MAX}", errors)
    tb.finish()


# EQUAL HEADERS AND THE SCAN ORDER
SPLIT_ID_LANES = range(19)  # lanes whose crossing ID jumps by 27 from the window B slot on


@cocotb.test()
async def test_equal_headers_scan_order(dut):
    """Lanes in three groups of 12 at skews -2, 0 and 2. The skew -2 candidates count 36, the skew 0
    ones 24 and the skew 2 ones 12, and the skew 0 group wins whether its lanes come first or last
    in the scan: its other candidates tie with the winner (same h and b) and the skew -2 ones are
    earlier. In a third run every lane is at skew 0 and lanes 0 to 18 raise their crossing ID by 27
    from the frame of window B on. Their window B candidates hold 19 lanes with the same h as the
    window A candidates, which hold 36, and are not later, so the first in the scan wins: the lock
    keeps the crossing IDs of window A and lanes 0 to 18 get the header verdict."""
    tb = AlignBench(dut, budget=run_budget(3))
    for name, skews in (("winner group first", (0, -2, 2)), ("winner group last", (2, -2, 0))):
        errors = len(tb.errors)
        senders, q0, first, end = await placed_run(
            tb, lambda slot, lane, locked, skews=skews: LaneFrame(skew=skews[lane // 12]), random_q_nominal(tb))
        finish_run(tb, senders, all_good, 0, first, end, name, errors)

    errors = len(tb.errors)
    q_nominal = WINDOW_A + int(tb.rng.integers(0, EVENT_CLKS))   # slot 0 in window A, slot 1 in window B
    window_b = -(-(2 * EVENT_CLKS - q_nominal) // EVENT_CLKS)   # first slot with its header in window B

    def split_id(slot, lane, locked):
        return LaneFrame(skew=0, bcid_offset=27 if lane in SPLIT_ID_LANES and slot >= window_b else 0)

    senders, q0, first, end = await placed_run(tb, split_id, q_nominal)
    finish_run(tb, senders, lambda slot: [towers.HEADER if lane in SPLIT_ID_LANES else GOOD for lane in range(N_LANES)],
               0, first, end, "crossing ID 27 up from window B on lanes 0 to 18", errors)
    tb.finish()
