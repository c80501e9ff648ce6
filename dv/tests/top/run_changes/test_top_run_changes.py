import cocotb
from cocotb.triggers import RisingEdge

import vytb  # noqa: F401
from run_changes.livesearch import (ExactWriter, check_rule_decides, common_offsets, events_take, events_take_either,
                                    outcome, start_offsets)
from vymodel import link, regs, towers
from vytb.clock import cycle
from vytb.scenario import LONG, Scenario, first_after_search, menu_settings, physics_towers, seed
from vytb.top import (EVENT_CLKS, N_LANES, PHASE_DECISION, RELEASE_LAST, SKEW_MAX, assert_clean, check_counters,
                      check_run, frame_words, last_started, split_segments, wait_decisions, write_at)

ALL = (1 << N_LANES) - 1
GOOD = towers.GOOD
SLOT_A = 5
SLOT_B = 11
SKEWS = [lane % (SKEW_MAX + 1) for lane in range(N_LANES)]
NOMINAL = [0] * N_LANES
LAST_RELEASE = RELEASE_LAST


def sender_index(sc, phase0):
    return (phase0 - sc.base + 40) // EVENT_CLKS


def frames_ahead(sc):
    """Stimulus check: the writes after start() ended before the first frame is due."""
    assert cycle() < sc.phase0(0) + min(SKEWS), (f"setup writes ran to clock {cycle()}, past the first frame "
                                                 f"due at {sc.phase0(0) + min(SKEWS)}")


def send(sc, k, bcid, skews=SKEWS, slot_of=lambda lane: SLOT_A, bcid_of=None):
    """Frames of sender event k on every lane, each at its own skew, slot and crossing ID."""
    tb = sc.tb
    raw = physics_towers(sc.rng)
    tb.events[k] = (sc.phase0(k), bcid, raw)
    for lane in range(N_LANES):
        lane_bcid = bcid if bcid_of is None else bcid_of(lane)
        tb.lanes.add_words(lane, sc.phase0(k) + skews[lane], frame_words(raw, lane, lane_bcid, slot_of(lane)))


async def write_enable(tb, enable, value, target):
    """LANE_ENABLE_LO near target, then LANE_ENABLE_HI where it changes, each logged with the
    enables it leaves; return the clock of the first write."""
    now = enable.writes[-1][1] if enable.writes else enable.initial
    done = await write_at(tb, regs.LANE_ENABLE_LO, value & 0xFFFFFFFF, target)
    now = (now & ~0xFFFFFFFF) | (value & 0xFFFFFFFF)
    enable.log(done, now)
    if value >> 32 != now >> 32:
        enable.log(await tb.write(regs.LANE_ENABLE_HI, value >> 32), value)
    return done


async def expect_status(tb, locked, what):
    status = await tb.read(regs.STATUS)
    want = regs.STATUS_LOCKED if locked else regs.STATUS_SEARCHING
    got = status & (regs.STATUS_LOCKED | regs.STATUS_SEARCHING)
    assert got == want, f"STATUS {status:#x} {what}"


def check_intent(sc, result, n_sent, wanted_verdict, wanted_bcid=None):
    """The model must agree with what the stimulus was built for, so that a match with
    the model also means the design did what the test is about."""
    decided = set()
    for exp in result.expected:
        k = sender_index(sc, exp.phase0)
        if k >= n_sent:
            continue
        decided.add(k)
        if wanted_bcid is not None:
            assert exp.bcid == wanted_bcid(k), (f"sender event {k}: model crossing ID {exp.bcid}, "
                                                f"test built for {wanted_bcid(k)}")
        for lane, got in enumerate(exp.verdicts):
            want = wanted_verdict(k, lane)
            assert got == want, (f"sender event {k} lane {lane}: model verdict {towers.VERDICT_NAMES[got]}, "
                                 f"test built for {towers.VERDICT_NAMES[want]}")
    return decided


async def check_all(dut, tb, result):
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    dut._log.info(f"{len(tb.decisions.seen)} decisions and {len(tb.records)} records match the model, "
                  f"lock phase 0 at {[lock.first_event for lock in result.locks]}")


# ORBIT
ORBIT_RUN1 = 1000
ORBIT_RUN2 = 720
ORBIT_IN_SEARCH = 2000
ORBIT_RUN3 = 1500
ORBIT_SENT = 37


def orbit_bcid(k):
    """Crossing IDs as sent: run 1 wraps at 1,000 after sender event 9, run 2 at 720
    after 20 and run 3 at 1,500 after 33. Frames between runs already count in the
    orbit of the next one."""
    if k < 12:
        return (913 + 9 * k) % ORBIT_RUN1
    if k < 24:
        return (641 + 9 * (k - 12)) % ORBIT_RUN2
    return (1412 + 9 * (k - 24)) % ORBIT_RUN3


@cocotb.test()
async def test_orbit_write_waits_for_next_search(dut):
    """ORBIT written while locked and during a search acts only from the next search:
    run 1 keeps wrapping at 1,000 after a write of 720 and RESYNC brings 720, run 2 keeps
    720 after writes of 2,000 during its search and 1,500 while locked, and RUN cleared and
    set brings 1,500."""
    sc = Scenario(dut, backpressure=0.2, budget=9000)
    await sc.start(menu_settings(), orbit=ORBIT_RUN1)
    tb = sc.tb
    for k in range(ORBIT_SENT):
        send(sc, k, orbit_bcid(k))
    orbit = link.Register(ORBIT_RUN1)
    run1 = await sc.run_at(0, 40)

    # run 1, first event is sender event 6
    await tb.wait_cycle(sc.phase0(8))
    await expect_status(tb, True, "before the ORBIT write of run 1")
    done = await write_at(tb, regs.ORBIT, ORBIT_RUN2, sc.phase0(8) + 30)
    orbit.log(done, ORBIT_RUN2)
    readback = await tb.read(regs.ORBIT)
    assert readback == ORBIT_RUN2, f"ORBIT reads {readback} after a write of {ORBIT_RUN2}"
    dut._log.info(f"ORBIT {ORBIT_RUN2} written at phase {done - sc.phase0(8)} of sender event 8")
    resync = await write_at(tb, regs.RESYNC, 1, sc.phase0(11) + 30)

    # run 2, search from the end of the release of event 11, first event 18
    done = await write_at(tb, regs.ORBIT, ORBIT_IN_SEARCH, sc.phase0(15) + 40)
    orbit.log(done, ORBIT_IN_SEARCH)
    await expect_status(tb, False, "after the ORBIT write during the search of run 2")
    dut._log.info(f"ORBIT {ORBIT_IN_SEARCH} written at q about {done - sc.phase0(11) - LAST_RELEASE}")
    await tb.wait_cycle(sc.phase0(20))
    await expect_status(tb, True, "before the ORBIT write of run 2")
    orbit.log(await write_at(tb, regs.ORBIT, ORBIT_RUN3, sc.phase0(20) + 30), ORBIT_RUN3)
    await tb.wait_cycle(sc.phase0(23) + 30 - 6)
    await tb.set_run(0)

    # run 3
    run3 = await sc.run_at(25, 40)
    await tb.drain()

    segments = split_segments(tb.decisions.seen)
    assert segments, "no decision seen"
    starts = [run1, segments[0][-1].cycle - PHASE_DECISION + LAST_RELEASE, run3]
    result = check_run(tb, search_starts=starts, orbit=orbit)
    assert [lock.orbit for lock in result.locks] == [ORBIT_RUN1, ORBIT_RUN2, ORBIT_RUN3], \
        f"searches took ORBIT {[lock.orbit for lock in result.locks]} in the model"
    await check_all(dut, tb, result)
    assert len(result.segments) == 3, f"{len(result.segments)} runs of decisions, expected 3"
    # The skews put phase 0 on the skew-2 headers, so the event grid of run 1 is the model's lock.
    got = result.segments[0][-1].cycle - PHASE_DECISION
    assert got in last_started(result.locks[0].first_event, resync), \
        f"run 1 ends with phase 0 at {got} after RESYNC at {resync}"
    decided = check_intent(sc, result, ORBIT_SENT, lambda k, lane: GOOD, orbit_bcid)
    planned = set(range(6, 12)) | set(range(18, 24)) | set(range(31, ORBIT_SENT))
    assert decided == planned, f"sender events decided {sorted(decided)}, planned {sorted(planned)}"


# LANE ENABLE DURING A SEARCH
ENABLE_AT_RUN = (1 << 24) - 1
FAR_LATE = set(range(30, 36))
ENABLE_PLAN = [                                           # (q, enable)
    (150, ALL),                                           # between the window-A and window-B headers
    (205, ALL & ~(1 << 5 | 1 << 17 | 1 << 33)),           # among the window-B headers
    (300, ALL & ~(1 << 5 | 1 << 17 | 1 << 29)),           # after window B, before the records close
]
SEARCH_SENT = 11


@cocotb.test()
async def test_lane_enable_during_search(dut):
    """Lane enables written three times during a search (lanes 24 to 35 on, some of them sending
    30 clocks late, then lanes 5, 17, 33 off, then 33 on and 29 off), all before q = 321: the
    search locks on the lanes enabled at q = 323, and every event takes the enables in force."""
    sc = Scenario(dut, backpressure=0.2, budget=7000)
    await sc.start(menu_settings(), enable=ENABLE_AT_RUN)
    tb = sc.tb
    skews = [30 if lane in FAR_LATE else skew for lane, skew in enumerate(SKEWS)]
    for k in range(SEARCH_SENT):
        send(sc, k, (3000 + 9 * k) % 3564, skews)
    enable = link.Register(ENABLE_AT_RUN)
    slot = link.Register(SLOT_A)
    run = await sc.run_at(0, 40)
    for q, value in ENABLE_PLAN:
        done = await write_enable(tb, enable, value, run + q)
        dut._log.info(f"LANE_ENABLE {value:#011x} written at q about {done - run}")
        await expect_status(tb, False, f"after the enable writes at q about {q}")
    await tb.drain()

    result = check_run(tb, prepare_model=events_take(enable, slot), enable=enable, slot=slot)
    await check_all(dut, tb, result)
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions"
    off = {lane for lane in range(N_LANES) if not ENABLE_PLAN[-1][1] >> lane & 1}

    def wanted(k, lane):
        if lane in off:
            return towers.DISABLED
        return towers.LATE if lane in FAR_LATE else GOOD
    decided = check_intent(sc, result, SEARCH_SENT, wanted)
    assert decided == set(range(6, SEARCH_SENT)), f"sender events decided {sorted(decided)}"


# SLOT DURING A SEARCH
EARLY_SLOT = {10, 11, 12, 13}


@cocotb.test()
async def test_slot_during_search(dut):
    """SLOT written between the search windows, as the senders move to the new slot (four
    lanes one frame early): the search locks, and every lane is good with the new slot once
    locked."""
    sc = Scenario(dut, backpressure=0.2, budget=7000)
    await sc.start(menu_settings())
    tb = sc.tb

    def slot_of(k):
        return lambda lane: SLOT_B if k >= 3 or (k == 2 and lane in EARLY_SLOT) else SLOT_A
    for k in range(SEARCH_SENT):
        send(sc, k, (3000 + 9 * k) % 3564, slot_of=slot_of(k))
    enable = link.Register(ALL)
    slot = link.Register(SLOT_A)
    run = await sc.run_at(0, 40)
    done = await write_at(tb, regs.SLOT, SLOT_B, run + 150)
    slot.log(done, SLOT_B)
    dut._log.info(f"SLOT {SLOT_B} written at q about {done - run}")
    await expect_status(tb, False, "after the SLOT write")
    await tb.drain()

    result = check_run(tb, prepare_model=events_take(enable, slot), enable=enable, slot=slot)
    await check_all(dut, tb, result)
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions"
    decided = check_intent(sc, result, SEARCH_SENT, lambda k, lane: GOOD)
    assert decided == set(range(6, SEARCH_SENT)), f"sender events decided {sorted(decided)}"


# ENABLES AND SLOT THAT DECIDE THE LOCK
# Lanes 0 to 19 send the crossing IDs of the events and lanes 20 to 35 those one event
# ahead, so the lock tells which group had the majority of the lanes taking part.
FIRST = range(20)
SECOND_OFFSET = 9
RULE_SENT = 11
BCID0 = 3000


def lanes(group):
    return sum(1 << lane for lane in group)


def plain_bcid(k):
    return (BCID0 + 9 * k) % 3564


async def enable_search(dut, enable_at_run, plan, n_sent=RULE_SENT, orbit_plan=(), bcid0=BCID0, orbit_sent=3564):
    """Send the two groups, set RUN, write the enables and ORBIT at the planned q ((q, value)
    each) and drain. Return the scenario, the clock of the RUN write, the frames taken and
    the registers as written."""
    sc = Scenario(dut, backpressure=0.2, budget=9000)
    await sc.start(menu_settings(), enable=enable_at_run)
    tb = sc.tb
    for k in range(n_sent):
        send(sc, k, (bcid0 + 9 * k) % orbit_sent,
             bcid_of=lambda lane, k=k: (bcid0 + 9 * k + SECOND_OFFSET * (lane not in FIRST)) % orbit_sent)
    enable = link.Register(enable_at_run)
    slot = link.Register(SLOT_A)
    orbit = link.Register(3564)
    run = await sc.run_at(0, 40)
    writes = sorted([(q, "enable", value) for q, value in plan] + [(q, "orbit", value) for q, value in orbit_plan])
    for q, name, value in writes:
        if name == "enable":
            done = await write_enable(tb, enable, value, run + q)
        else:
            done = await write_at(tb, regs.ORBIT, value, run + q)
            orbit.log(done, value)
        dut._log.info(f"{name} {value:#x} written at q about {done - run}")
        await expect_status(tb, False, f"after the {name} write at q about {q}")
    await tb.drain()
    lane_frames = link.parse_lanes(tb.lanes.taken)
    return sc, run, lane_frames, dict(enable=enable, slot=slot, orbit=orbit)


@cocotb.test()
async def test_enable_off_before_close_moves_lock(dut):
    """Six lanes of the larger group off at q 250 and on again at q 345: 14 of the 30 lanes
    taking part against 16, so the smaller group takes the lock, which no reading of the
    enables at q = 0 or at the first event gives."""
    plan = [(250, ALL & ~lanes(range(6))), (345, ALL)]
    sc, run, lane_frames, live = await enable_search(dut, ALL, plan)
    check_rule_decides(lane_frames, range(run - 1, run + 4), live["slot"], live["enable"], live["orbit"],
                       ["enables at q = 0", "enables at the first event"])
    result = check_run(sc.tb, prepare_model=events_take(live["enable"], live["slot"]), **live)
    await check_all(dut, sc.tb, result)
    decided = check_intent(sc, result, RULE_SENT,
                           lambda k, lane: towers.HEADER if lane in FIRST else GOOD,
                           lambda k: plain_bcid(k) + SECOND_OFFSET)
    assert decided == set(range(6, RULE_SENT)), f"sender events decided {sorted(decided)}"


@cocotb.test()
async def test_enable_on_by_close_counts(dut):
    """Lanes 0 to 9 off at every header of the search and on at q 290, lanes 0 to 5 off at
    q 345: the records of lanes 0 to 9 count and the larger group takes the lock with 20 of
    36, where the enables at q = 0, at the first event or at each header give another lock."""
    start = ALL & ~lanes(range(10))
    plan = [(290, ALL), (345, ALL & ~lanes(range(6)))]
    sc, run, lane_frames, live = await enable_search(dut, start, plan)
    check_rule_decides(lane_frames, range(run - 1, run + 4), live["slot"], live["enable"], live["orbit"],
                       ["enables at q = 0", "enables at the first event", "records of lanes enabled at the header"])
    result = check_run(sc.tb, prepare_model=events_take(live["enable"], live["slot"]), **live)
    await check_all(dut, sc.tb, result)

    def wanted(k, lane):
        if lane < 6:
            return towers.DISABLED
        return GOOD if lane in FIRST else towers.HEADER
    decided = check_intent(sc, result, RULE_SENT, wanted, plain_bcid)
    assert decided == set(range(6, RULE_SENT)), f"sender events decided {sorted(decided)}"


@cocotb.test()
async def test_no_lane_enabled_at_close(dut):
    """Every lane off at q 300 and on again at q 345: no lane takes part, so the lock comes at
    q = 409 (period start at 405) with crossing ID 0, and every lane has a wrong crossing ID
    once locked."""
    plan = [(300, 0), (345, ALL)]
    sc, run, lane_frames, live = await enable_search(dut, ALL, plan)
    check_rule_decides(lane_frames, range(run - 1, run + 4), live["slot"], live["enable"], live["orbit"],
                       ["enables at q = 0", "enables at the first event"])
    result = check_run(sc.tb, prepare_model=events_take(live["enable"], live["slot"]), **live)
    await check_all(dut, sc.tb, result)
    lock = result.locks[0]
    assert lock.first_period - lock.q0 == link.START_MIN and lock.first_bcid == 0 and lock.lanes == 0, \
        f"model lock with its first period start at q = {lock.first_period - lock.q0} and crossing ID " \
        f"{lock.first_bcid}"
    first = sender_index(sc, lock.first_event)
    decided = check_intent(sc, result, RULE_SENT - 1, lambda k, lane: towers.HEADER, lambda k: 9 * (k - first))
    assert decided == set(range(first, RULE_SENT - 1)), f"sender events decided {sorted(decided)}"


ORBIT_NEW = 1000
ORBIT_LATE = 2000
WRAP_BCID0 = 886      # crossing IDs wrap at 1,000 from sender event 13
WRAP_SENT = 16


@cocotb.test()
async def test_enable_off_fails_search_orbit_retaken(dut):
    """ORBIT 1,000 written at q 200, four lanes of the larger group off at q 250 (16 of 32 on
    each side, no majority) and on again at q 345: the search starts again, takes ORBIT 1,000
    and every enable, and locks on the larger group with crossing IDs that wrap at 1,000.
    ORBIT 2,000 written during the second search is not taken."""
    plan = [(250, ALL & ~lanes(range(4))), (345, ALL)]
    orbit_plan = [(200, ORBIT_NEW), (600, ORBIT_LATE)]
    sc, run, lane_frames, live = await enable_search(dut, ALL, plan, WRAP_SENT, orbit_plan, WRAP_BCID0, ORBIT_NEW)
    check_rule_decides(lane_frames, range(run - 1, run + 4), live["slot"], live["enable"], live["orbit"],
                       ["enables at q = 0", "enables at the first event"])
    result = check_run(sc.tb, prepare_model=events_take(live["enable"], live["slot"]), **live)
    await check_all(dut, sc.tb, result)
    assert result.locks[0].q0 - run >= link.RECORD_END, "the model locks in the first search"
    assert result.locks[0].orbit == ORBIT_NEW, f"the second search took ORBIT {result.locks[0].orbit} in the model"
    decided = check_intent(sc, result, WRAP_SENT, lambda k, lane: GOOD if lane in FIRST else towers.HEADER,
                           lambda k: (WRAP_BCID0 + 9 * k) % ORBIT_NEW)
    assert {13, 14, 15} <= decided and min(decided) >= 10, f"sender events decided {sorted(decided)}"


SLOT_C = 2


@cocotb.test()
async def test_slot_between_windows_decides_lock(dut):
    """Lanes 0 to 9 send SLOT_A, lanes 10 to 19 SLOT_B and the rest a third slot until the
    search is over, and SLOT goes from SLOT_A to SLOT_B between the headers of window A and
    window B: window A of lanes 0 to 9 and window B of lanes 10 to 19 are valid, 20 of 36,
    so the first search locks. SLOT read at q = 0, at the frame end or at q = 324 leaves
    10 lanes and no lock."""
    sc = Scenario(dut, backpressure=0.2, budget=7000)
    await sc.start(menu_settings())
    tb = sc.tb

    def slot_of(k):
        if k >= 4:
            return lambda lane: SLOT_B
        return lambda lane: SLOT_A if lane < 10 else SLOT_B if lane < 20 else SLOT_C
    for k in range(RULE_SENT):
        send(sc, k, plain_bcid(k), slot_of=slot_of(k))
    enable = link.Register(ALL)
    slot = link.Register(SLOT_A)
    run = await sc.run_at(0, 40)
    done = await write_at(tb, regs.SLOT, SLOT_B, run + 168)
    slot.log(done, SLOT_B)
    dut._log.info(f"SLOT {SLOT_B} written at q about {done - run}")
    await expect_status(tb, False, "after the SLOT write")
    await tb.drain()

    lane_frames = link.parse_lanes(tb.lanes.taken)
    headers = [frame.header_clock for frames in lane_frames for frame in frames]
    assert all(slot.quiet(clock, 8) for clock in headers), "SLOT written within 8 clocks of a header"
    check_rule_decides(lane_frames, range(run - 1, run + 4), slot, enable, 3564,
                       ["SLOT at q = 0", "SLOT at the frame end", "SLOT at q = 324"])
    result = check_run(tb, prepare_model=events_take(enable, slot), enable=enable, slot=slot)
    await check_all(dut, tb, result)
    decided = check_intent(sc, result, RULE_SENT, lambda k, lane: GOOD, plain_bcid)
    assert decided == set(range(6, RULE_SENT)), f"sender events decided {sorted(decided)}"


# WRITES AT THE EXACT CLOCKS A SEARCH OR AN EVENT TAKES THEM
# Every write below completes in a chosen clock at the ports. The search start is
# known only to within a few clocks of the write that starts it, so each sweep
# places the write at every clock of a range that covers the named clocks for any
# start the model allows, and every search is checked alone against the model. The
# starts that fit must then agree on one delay, which tells the q of each write.
def lanes_of(group):
    return sum(1 << lane for lane in group)


def sweep(ci, long_range):
    return list(long_range if LONG else ci)


def q_text(clock, origins):
    return "q " + "/".join(str(clock - origin) for origin in origins)


# (larger group, enables before the close, enables written at the close), by seed
CLOSE_VARIANTS = [
    (range(20), ALL, ALL & ~lanes_of(range(6))),                  # six of the larger group off
    (range(20), ALL & ~lanes_of(range(10)), ALL),                 # ten of it on, off at every header
    (range(17, 36), ALL, ALL & ~lanes_of(range(32, 36))),         # four of it off in the upper word
]
CLOSE_EVENTS = 11
CLOSE_RESTORE = 350


def close_variant():
    return 0 if seed() == 1 else (seed() - 10) % len(CLOSE_VARIANTS)


@cocotb.test()
async def test_enable_write_at_close_of_records(dut):
    """A lane-enable write that tips the majority between two groups of lanes, one crossing
    apart, completes at every clock around q = 321 to 324 of successive searches: the model
    allows the lock of the enables at q = 323 (either reading for a write at q = 322 or 323),
    every search fits one common start delay, and the sweep covers q = 321 to 324 for it."""
    first_group, before, at_close = CLOSE_VARIANTS[close_variant()]
    high_word = (before ^ at_close) >> 32 != 0
    clocks = sweep(range(link.ENABLE_SURE - 1, link.RECORD_END + 4), range(link.ENABLE_SURE - 5, link.RECORD_END + 10))
    n_sent = CLOSE_EVENTS * len(clocks) + 4
    sc = Scenario(dut, backpressure=0.2, budget=4000 + EVENT_CLKS * (n_sent + 10))
    await sc.start(menu_settings(), enable=before)
    tb = sc.tb
    writer = ExactWriter(tb)
    await writer.measure(regs.SLOT, SLOT_A)
    frames_ahead(sc)
    for k in range(n_sent):
        send(sc, k, plain_bcid(k),
             bcid_of=lambda lane, k=k: (plain_bcid(k) + SECOND_OFFSET * (lane not in first_group)) % 3564)
    enable = link.Register(before)
    slot = link.Register(SLOT_A)
    addr, shift = (regs.LANE_ENABLE_HI, 32) if high_word else (regs.LANE_ENABLE_LO, 0)
    runs, anchors = [], []
    for index, clock in enumerate(clocks):
        runs.append(await sc.run_at(CLOSE_EVENTS * index, 40))
        anchors.append(writer.log.last_write(regs.CONTROL))
        for when, value in ((clock, at_close), (CLOSE_RESTORE, before)):
            done = await writer.write(addr, (value >> shift) & 0xFFFFFFFF, anchors[-1] + when)
            enable.log(done, value)
        await tb.wait_cycle(sc.phase0(CLOSE_EVENTS * index + 8) + 30)
        await tb.set_run(0)
    await tb.drain(stop=False)

    result = check_run(tb, search_starts=runs, prepare_model=events_take(enable, slot), enable=enable, slot=slot)
    await check_all(dut, tb, result)
    assert len(result.segments) == len(clocks), f"{len(result.segments)} runs of decisions, {len(clocks)} searches"
    offsets = start_offsets(result, anchors)
    common = common_offsets(offsets)
    frames = result.model.lane_frames
    for clock, lock in zip(clocks, result.locks):
        fits = common or offsets[0]
        seen = (True, lock.first_event, lock.first_bcid)
        taken = [name for name, value in (("counted", at_close), ("not counted", before))
                 if outcome(link.predict_lock(frames, lock.q0, slot, value, lock.orbit)) == seen]
        dut._log.info(f"write {clock} clocks after RUN ({q_text(clock, fits)}): enables {' or '.join(taken)}")
    dut._log.info(f"search starts {common} clocks after the RUN write's pready in every search")
    assert common, f"no one start delay fits every search: {offsets}"
    for delay in common:
        reached = {clock - delay for clock in clocks}
        assert set(range(link.ENABLE_SURE, link.RECORD_END + 1)) <= reached, \
            f"with the search {delay} clocks after RUN the writes reach q {sorted(reached)} only"


ORBIT_VALUES = (2000, 3564)    # crossing IDs sent stay from 2,100 to 3,000, so 2,000 leaves every lane wrong
ORBIT_BCID0 = 2100
ORBIT_EVENTS = 9


@cocotb.test()
async def test_orbit_write_at_search_start(dut):
    """ORBIT written, 2,000 and 3,564 by turns, to complete at every clock around the start of
    searches that follow the last release of a run, after RESYNC or (long seeds, every second
    search) after RUN cleared and set again during that release: each search takes the ORBIT in
    force at q = 0, which the crossing IDs of its decisions show, every search fits one common
    start delay from the end of the release, and the writes fall on both sides of q = 0."""
    clocks = sweep(range(-1, 6), range(-4, 9))
    n_sent = 12 + ORBIT_EVENTS * (len(clocks) + 2)
    sc = Scenario(dut, backpressure=0.2, budget=4000 + EVENT_CLKS * (n_sent + 10))
    await sc.start(menu_settings())
    tb = sc.tb
    writer = ExactWriter(tb)
    await writer.measure(regs.SLOT, SLOT_A)
    frames_ahead(sc)
    for k in range(n_sent):
        send(sc, k, ORBIT_BCID0 + 9 * k)
    assert ORBIT_BCID0 + 9 * n_sent < 3564
    orbit = link.Register(3564)
    await sc.run_at(0, 40)
    first = await wait_decisions(tb, 1)
    event = sender_index(sc, first.cycle - PHASE_DECISION) + 2
    # The skews put phase 0 on the skew-2 headers, so the end of a release is taken from the grid of the
    # run's decisions, which the model's lock of that run is checked against below.
    grid = first.cycle - PHASE_DECISION
    anchors = []
    for index, clock in enumerate(clocks):
        assert event + ORBIT_EVENTS < n_sent, "the searches ran past the frames sent"
        restart = "RUN" if LONG and index % 2 else "RESYNC"
        await tb.wait_cycle(sc.phase0(event) + 30)
        await expect_status(tb, True, f"before the {restart} of search {index + 1}")
        if restart == "RUN":
            await tb.set_run(0)
            await tb.wait_cycle(sc.phase0(event) + 100)
            await tb.set_run(1)
        else:
            await tb.write(regs.RESYNC, 1)
        anchors.append(grid + EVENT_CLKS * (event - sender_index(sc, grid)) + LAST_RELEASE)
        value = ORBIT_VALUES[index % 2]
        orbit.log(await writer.write(regs.ORBIT, value, anchors[-1] + clock), value)
        for _ in range(40 * EVENT_CLKS):
            if tb.decisions.seen[-1].cycle > anchors[-1] + link.START_MIN:
                break
            await RisingEdge(dut.clk_i)
        grid = tb.decisions.seen[-1].cycle - PHASE_DECISION
        event = sender_index(sc, grid) + 2
    await tb.drain()

    result = check_run(tb, orbit=orbit)
    await check_all(dut, tb, result)
    assert len(result.segments) == len(clocks) + 1, f"{len(result.segments)} runs of decisions"
    for anchor, lock in zip(anchors, result.locks):
        assert (anchor - LAST_RELEASE - lock.first_event) % EVENT_CLKS == 0, \
            f"release end taken as {anchor}, off the grid of the model's lock at {lock.first_event}"
    offsets = start_offsets(result, [None] + anchors)[1:]
    common = common_offsets(offsets)
    taken = set()
    for index, (clock, lock) in enumerate(zip(clocks, result.locks[1:])):
        taken.add(lock.orbit == ORBIT_VALUES[index % 2])
        dut._log.info(f"ORBIT written {clock} clocks after the end of the release ({q_text(clock, common)}): "
                      f"search took {lock.orbit}, first crossing ID {lock.first_bcid}")
    dut._log.info(f"search starts {common} clocks after the end of the last release in every search")
    assert common, f"no one start delay fits every search: {offsets}"
    assert taken == {True, False}, "the writes never crossed the clock at which the searches take ORBIT"


# SLOT at the window-B header of the lane that decides the majority: the larger group
# has 18 lanes with valid window-A records and lane SLOT_LANE, whose frames of both
# windows already carry the new SLOT, so that it counts only if SLOT changes by its
# window-B header. Without it the search finds 18 of 36 and starts again.
SLOT_LANE = 18
SLOT_FIRST = set(range(SLOT_LANE + 1))
SLOT_EVENTS = 15


def header_slot(k, lane):
    step = k % SLOT_EVENTS
    if step >= 4 or (lane == SLOT_LANE and step >= 2):
        return SLOT_B
    return SLOT_A


@cocotb.test()
async def test_slot_write_at_header_clock(dut):
    """SLOT written to complete from a few clocks before to a few after the clock at which the
    window-B header of the lane that decides the majority is compared, one search each: the
    search compares SLOT as it is two clocks after the header reaches the lane input, so it
    locks at once when the write completes by then and starts again when it completes after
    it, as the model gives for every write."""
    clocks = sweep(range(link.RX_DELAY - 2, link.RX_DELAY + 3), range(link.RX_DELAY - 4, link.RX_DELAY + 5))
    n_sent = SLOT_EVENTS * len(clocks) + 4
    sc = Scenario(dut, backpressure=0.2, budget=4000 + EVENT_CLKS * (n_sent + 10))
    await sc.start(menu_settings())
    tb = sc.tb
    writer = ExactWriter(tb)
    await writer.measure(regs.SLOT, SLOT_A)
    frames_ahead(sc)
    for k in range(n_sent):
        send(sc, k, plain_bcid(k), slot_of=lambda lane, k=k: header_slot(k, lane),
             bcid_of=lambda lane, k=k: (plain_bcid(k) + SECOND_OFFSET * (lane not in SLOT_FIRST)) % 3564)
    enable = link.Register(ALL)
    slot = link.Register(SLOT_A)
    runs, headers = [], []
    for index, clock in enumerate(clocks):
        start = SLOT_EVENTS * index
        runs.append(await sc.run_at(start, 40))
        headers.append(sc.phase0(start + 3) + SKEWS[SLOT_LANE])
        slot.log(await writer.write(regs.SLOT, SLOT_B, headers[-1] + clock), SLOT_B)
        await tb.wait_cycle(sc.phase0(start + SLOT_EVENTS - 2) + 30)
        await tb.set_run(0)
        slot.log(await writer.write(regs.SLOT, SLOT_A, sc.phase0(start + SLOT_EVENTS - 1) + 60), SLOT_A)
    await tb.drain(stop=False)

    segments = split_segments(tb.decisions.seen)
    for clock, run in zip(clocks, runs):
        locks = [seg[0].cycle - PHASE_DECISION - run for seg in segments if seg[0].cycle > run]
        dut._log.info(f"SLOT written {clock} clocks from the window-B header of lane {SLOT_LANE}: first event "
                      f"{locks[0] if locks else None} clocks after the RUN write, by the specification "
                      f"{'in the first search' if clock <= 0 else 'after a restart'}")
    lane_frames = link.parse_lanes(tb.lanes.taken)
    taken = {frame.header_clock for frame in lane_frames[SLOT_LANE]}
    assert set(headers) <= taken, f"lane {SLOT_LANE} headers not at the planned clocks {sorted(set(headers) - taken)}"
    result = check_run(tb, search_starts=runs, prepare_model=events_take(enable, slot), enable=enable, slot=slot)
    await check_all(dut, tb, result)
    assert len(result.segments) == len(clocks), f"{len(result.segments)} runs of decisions, {len(clocks)} searches"
    outcomes = {}
    for clock, lock, run in zip(clocks, result.locks, runs):
        first = lock.q0 - run < link.RECORD_END
        outcomes[clock] = first
        dut._log.info(f"SLOT written {clock} clocks from the window-B header of lane {SLOT_LANE}: "
                      f"{'locked in the first search' if first else 'locked after a restart'}")
    assert set(outcomes.values()) == {True, False}, f"the writes never crossed the header clock: {outcomes}"


# LIVE WRITES AT PHASE 74 WHILE LOCKED
LIVE_LANES = (7, 33)
SLOT_WRONG = 9


@cocotb.test()
async def test_enable_and_slot_writes_at_phase_74(dut):
    """While locked, a lane disabled and enabled again, then SLOT set wrong and right again, each
    write completing at one phase from two before phase 72 to two after phase 75 of an event: a
    write by phase 72 applies to that event, one from phase 75 on to the next, and one at phase
    73 or 74 to one of the two, which the model tells from the record; the lock is kept."""
    phases = sweep(range(regs.LIVE_TAKE_SURE - 1, regs.LIVE_TAKE_LATE + 2),
                   range(regs.LIVE_TAKE_SURE - 4, regs.LIVE_TAKE_LATE + 5))
    lane = LIVE_LANES[0] if seed() % 2 else LIVE_LANES[1]
    addr, shift = (regs.LANE_ENABLE_HI, 32) if lane >= 32 else (regs.LANE_ENABLE_LO, 0)
    n_sent = 16 + 8 * len(phases)
    sc = Scenario(dut, backpressure=0.2, budget=4000 + EVENT_CLKS * (n_sent + 10))
    await sc.start(menu_settings())
    tb = sc.tb
    writer = ExactWriter(tb)
    await writer.measure(regs.SLOT, SLOT_A)
    frames_ahead(sc)
    # Nominal headers through the search put phase 0 on them, so the write phases count from the
    # nominal header. The skews would put it on the skew-2 headers.
    skewed = first_after_search(sc, 0, 40)
    for k in range(n_sent):
        send(sc, k, plain_bcid(k), NOMINAL if k < skewed else SKEWS)
    enable = link.Register(ALL)
    slot = link.Register(SLOT_A)
    await sc.run_at(0, 40)
    first = await wait_decisions(tb, 1)
    base = sender_index(sc, first.cycle - PHASE_DECISION) + 2
    assert (first.cycle - PHASE_DECISION - sc.base) % EVENT_CLKS == 0, "events off the sender's grid"
    assert base - 2 >= skewed, f"first event decided is sender event {base - 2}, sent at skew 0 before {skewed}"
    assert base + 8 * len(phases) + 4 < n_sent
    writes = []                 # (event of the write, phase, register, value)
    for index, phase in enumerate(phases):
        for step, value in ((0, ALL & ~(1 << lane)), (2, ALL)):
            event = base + 4 * index + step
            enable.log(await writer.write(addr, (value >> shift) & 0xFFFFFFFF, sc.phase0(event) + phase), value)
            writes.append((event, phase, "enable", value))
    for index, phase in enumerate(phases):
        for step, value in ((0, SLOT_WRONG), (2, SLOT_A)):
            event = base + 4 * (len(phases) + index) + step
            slot.log(await writer.write(regs.SLOT, value, sc.phase0(event) + phase), value)
            writes.append((event, phase, "slot", value))
    await tb.drain()

    chosen = {}
    result = check_run(tb, prepare_model=events_take_either(enable, slot, chosen), enable=enable, slot=slot)
    await check_all(dut, tb, result)
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions, the lock was not kept"
    taken_by = {}
    for event, phase, name, value in writes:
        pick = chosen.get(sc.phase0(event))
        assert pick is not None, f"no model reading fits the event of the {name} write at phase {phase}"
        here = pick[0 if name == "enable" else 1] == value
        taken_by.setdefault(name, []).append((phase, here))
        dut._log.info(f"{name} {value:#x} written at phase {phase} of event {event}: "
                      f"{'taken by that event' if here else 'taken from the next event'}")
    for name, pairs in taken_by.items():
        here = sorted({phase for phase, took in pairs if took})
        later = sorted({phase for phase, took in pairs if not took})
        dut._log.info(f"{name}: writes at phases {here} applied to their event, at {later} to the next")
        assert set(phases) == set(here) | set(later)
