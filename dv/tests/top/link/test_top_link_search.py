import cocotb
from cocotb.triggers import RisingEdge

import vytb  # noqa: F401
from run_changes.livesearch import ApbLog, events_take
from vymodel import link, regs, towers
from vytb.clock import cycle, watchdog
from vytb.scenario import menu_settings, physics_towers, seed
from vytb.top import (ALL_LANES, EVENT_CLKS, JITTER_MAX, LATENCY_L_MAX, N_LANES, PERIOD_LEAD, PHASE_DECISION,
                      SKEW_MAX, LaneFrame, TopBench, check_counters, check_run, nominal_latency, split_segments)

GOOD = towers.GOOD
NAMES = towers.VERDICT_NAMES
SLOTS = 16                # frames per lane, one every 81 clocks
QUEUE_LEAD = 12           # a frame is queued this many clocks before its nominal header
BCID0 = 3100
LATE_KIND = 4             # LANE_ERR counter of late verdicts
RUN_BUDGET = 30000        # clocks of one run, reset and initialization included
ABSENT_LANES = (0, 35, 17) if seed() == 1 else (0, 35, 6 + seed() % 28)
LATENCY_LANE = 17         # the one lane at its nominal header in the latency cases


class GridSender:
    """Frames on every lane, one per slot n with its nominal header at base + 81 n.

    The start and error of each frame come from lane_frame(n, lane), asked when the frame is
    queued, so that the stimulus can follow what the test has read from STATUS so far.
    """

    def __init__(self, tb, rng, base, lane_frame, slots=SLOTS):
        self.tb = tb
        self.rng = rng
        self.base = base
        self.lane_frame = lane_frame
        self.slots = slots
        self.task = cocotb.start_soon(self._run())

    def nominal(self, n):
        return self.base + EVENT_CLKS * n

    def bcid(self, n):
        return (BCID0 + 9 * n) % self.tb.orbit

    def slot_of(self, clock):
        """Slot whose nominal header is nearest to clock."""
        return (clock - self.base + EVENT_CLKS // 2) // EVENT_CLKS

    async def _run(self):
        for n in range(self.slots):
            await self.tb.wait_cycle(self.nominal(n) - QUEUE_LEAD)
            frames = [self.lane_frame(n, lane) for lane in range(N_LANES)]
            self.tb.send_event(n, self.nominal(n), self.bcid(n), physics_towers(self.rng), frames)

    async def done(self):
        await self.task


async def wait_locked(tb, budget=3000):
    """Poll STATUS until LOCKED reads 1; return the clock of that read."""
    start = cycle()
    while cycle() - start < budget:
        status = await tb.read(regs.STATUS)
        if status & regs.STATUS_LOCKED:
            assert not status & regs.STATUS_SEARCHING, f"STATUS {status:#x}: LOCKED and SEARCHING both set"
            return cycle()
        assert status & regs.STATUS_SEARCHING, f"STATUS {status:#x} while waiting for the lock"
    raise AssertionError(f"LOCKED not read within {budget} clocks")


async def stop_after_frames(tb, sender):
    """Clear RUN in the event of the last slot, so that every event decided had frames, and
    wait for its decision and record."""
    await sender.done()
    await tb.wait_cycle(sender.nominal(sender.slots - 1) + 20)
    await tb.set_run(0)
    await tb.drain(stop=False)


def check_timing(tb, sender, offset):
    """Every decision at PHASE_DECISION of an event whose phase 0 lies offset clocks from its
    slot's nominal header, with that slot's crossing ID, one event after another."""
    errors = []
    decisions = [dec for dec in tb.decisions.seen if sender.slot_of(dec.cycle - PHASE_DECISION) < sender.slots]
    if not decisions:
        return ["no decision of an event with frames"]
    first = sender.slot_of(decisions[0].cycle - PHASE_DECISION)
    for index, dec in enumerate(decisions):
        n = first + index
        want = sender.nominal(n) + offset + PHASE_DECISION
        if (dec.cycle, dec.bcid) != (want, sender.bcid(n)):
            errors.append(f"decision {index} at clock {dec.cycle} with crossing ID {dec.bcid}, expected clock "
                          f"{want} (slot {n}) with crossing ID {sender.bcid(n)}")
    return errors


def check_latency(dut, tb, sender):
    """Every decision L clocks after the nominal trailer of the slot its crossing ID names, L the
    same for every event and inside the specified range. Returns L by decision and the errors."""
    headers = {sender.bcid(n): sender.nominal(n) for n in range(sender.slots)}
    latencies, errors = nominal_latency(tb.decisions.seen, headers)
    dut._log.info(f"decisions {sorted(set(latencies))} clocks after the nominal trailer")
    return latencies, errors


def check_events(tb, sender):
    """Exactly one decision for every slot from the first decided one to the last, found by crossing
    ID alone, so that no event is lost or decided twice."""
    slot_of_bcid = {sender.bcid(n): n for n in range(sender.slots)}
    slots = [slot_of_bcid.get(dec.bcid) for dec in tb.decisions.seen]
    if not slots:
        return ["no decision"]
    if None in slots:
        return [f"decisions with crossing IDs {[dec.bcid for dec in tb.decisions.seen]}, not all sent"]
    if slots != list(range(slots[0], sender.slots)):
        return [f"decisions of slots {slots}, expected one for each slot from {slots[0]} to {sender.slots - 1}"]
    return []


def check_intent(sender, result, wanted):
    """The model verdicts of every event with frames against the verdicts the case was built
    for (wanted(n, lane)), so that a match with the model also shows the case itself."""
    errors = []
    for exp in result.expected:
        n = sender.slot_of(exp.phase0)
        if n >= sender.slots:
            continue
        for lane, got in enumerate(exp.verdicts):
            want = wanted(n, lane)
            if got != want:
                errors.append(f"slot {n} (crossing ID {exp.bcid}) lane {lane}: model verdict {NAMES[got]}, case "
                              f"built for {NAMES[want]}")
    return errors


def record_errors(tb, sender, result, lane_bits_of):
    """Quality word of every record of an event with frames: lane bits as the case gives them
    and no flag but crc for a lane bit of a crc verdict."""
    errors = []
    slot_of_bcid = {sender.bcid(n): n for n in range(sender.slots)}
    for _, words in tb.records:
        n = slot_of_bcid.get((words[0] >> 44) & 0xFFF)
        if n is None:
            continue
        flags, lanes = (words[1] >> 48) & 0xFFFF, words[1] & ALL_LANES
        want_lanes, want_flags = lane_bits_of(n)
        event_flags = flags & (towers.QF_LANE_ERROR | towers.QF_LATE | towers.QF_CRC | towers.QF_HEADER |
                               towers.QF_LENGTH | towers.QF_OVERFLOW)
        if (lanes, event_flags) != (want_lanes, want_flags):
            errors.append(f"record of slot {n}: lane bits {lanes:#011x} link flags {event_flags:#06x}, case built "
                          f"for {want_lanes:#011x} and {want_flags:#06x}")
    return errors


async def finish(dut, tb, sender, result_args, offset, wanted, lane_bits_of):
    """Drain the run and check it; return the mismatches, logged by kind."""
    await stop_after_frames(tb, sender)
    late = [await tb.read(regs.lane_err(lane, LATE_KIND)) for lane in range(N_LANES)]
    result = check_run(tb, **result_args)
    checks = {"model": result.errors}
    if not result.errors:
        checks["counters"] = await check_counters(tb, result)
    checks["decision timing"] = check_timing(tb, sender, offset)
    checks["latency"] = check_latency(dut, tb, sender)[1]
    checks["events"] = check_events(tb, sender)
    checks["verdicts"] = check_intent(sender, result, wanted)
    checks["quality words"] = record_errors(tb, sender, result, lane_bits_of)
    checks["late counters"] = [f"lane {lane}: LANE_ERR late counter reads {count}" for lane, count in enumerate(late)
                               if count]
    decided = sorted({sender.slot_of(exp.phase0) for exp in result.expected} & set(range(sender.slots)))
    if result.lock:
        dut._log.info(f"slots decided {decided}, lock phase 0 {result.lock.first_event - sender.nominal(decided[0])} "
                      f"clocks from the nominal header of slot {decided[0]}")
    if len(decided) < 6 or decided != list(range(decided[0], sender.slots)):
        checks["decisions"] = [f"slots {decided} decided, expected 6 or more up to slot {sender.slots - 1}"]
    dut._log.info("mismatches by check: " + ", ".join(f"{name} {len(errors)}" for name, errors in checks.items()))
    errors = [text for found in checks.values() for text in found]
    for text in errors[:30]:
        dut._log.error(text)
    return errors


# JITTER DURING THE SEARCH
@cocotb.test()
async def test_lock_on_jitter_then_skews(dut):
    """Every lane sends its frames 2 clocks early from the RUN write until LOCKED reads 1 and at
    its static skew (lane mod 5, 0 to 4) from then on: phase 0 falls 2 clocks before the
    nominal header, every lane is good in every event and decisions come at PHASE_DECISION of
    it, 114 clocks after the nominal trailer."""
    tb = TopBench(dut, seed(), backpressure=0.0)
    cocotb.start_soon(watchdog(dut.clk_i, RUN_BUDGET, "lock case"))
    rng = tb.rng
    await tb.reset()
    await tb.wait_init()
    locked = False

    def lane_frame(n, lane):
        return LaneFrame(skew=lane % (SKEW_MAX + 1) if locked else -JITTER_MAX)
    sender = GridSender(tb, rng, cycle() + 30, lane_frame)
    await tb.set_run(1)
    seen = await wait_locked(tb)
    locked = True
    moved = sender.slot_of(seen) + 1
    dut._log.info(f"LOCKED read at clock {seen}, lanes at their skews from slot {moved}")
    assert moved + 6 < SLOTS, f"lock at slot {moved - 1} leaves too few slots"

    errors = await finish(dut, tb, sender, {}, -JITTER_MAX, lambda n, lane: GOOD, lambda n: (0, 0))
    assert not errors, f"{len(errors)} mismatches"


# A LANE ABSENT FROM THE SEARCH
async def absent_lane(dut, tb, lane, disabled):
    """Lane `lane` at the nominal header and the other lanes 4 clocks after it. During the
    search the lane is disabled or sends a CRC error in every frame, and once LOCKED reads 1
    it is enabled again or sends clean frames."""
    rng = tb.rng
    tb.clear()
    await tb.reset()
    await tb.wait_init()
    without = ALL_LANES & ~(1 << lane)
    addr, shift = (regs.LANE_ENABLE_HI, 32) if lane >= 32 else (regs.LANE_ENABLE_LO, 0)
    await tb.configure(menu_settings(rng), enable=without if disabled else ALL_LANES)
    enable = link.Register(tb.enable)
    slot = link.Register(tb.slot)
    locked = False
    bad = set()

    def lane_frame(n, other):
        if other != lane:
            return LaneFrame(skew=SKEW_MAX)
        if not disabled and not locked:
            bad.add(n)
            return LaneFrame(error="crc")
        return LaneFrame()
    sender = GridSender(tb, rng, cycle() + 30, lane_frame)
    await tb.set_run(1)
    seen = await wait_locked(tb)
    locked = True
    enabled_at = None
    if disabled:
        enabled_at = await tb.write(addr, ALL_LANES >> shift & 0xFFFFFFFF)
        enable.log(enabled_at, ALL_LANES)
    dut._log.info(f"lane {lane} {'disabled' if disabled else 'with CRC errors'} in the search, LOCKED read at "
                  f"clock {seen}" + (f", enabled at {enabled_at}" if disabled else f", bad frames in slots "
                                     f"{sorted(bad)}"))

    def wanted(n, other):
        if other != lane:
            return GOOD
        if disabled:
            return towers.DISABLED if enabled_at > sender.nominal(n) + SKEW_MAX + regs.LIVE_TAKE_SURE else GOOD
        return towers.CRC if n in bad else GOOD

    def lane_bits_of(n):
        verdict = wanted(n, lane)
        flags = towers.QF_LANE_ERROR | towers.QF_CRC if verdict == towers.CRC else 0
        return (0 if verdict == GOOD else 1 << lane), flags
    result_args = {"enable": enable, "slot": slot, "prepare_model": events_take(enable, slot)} if disabled else {}
    return await finish(dut, tb, sender, result_args, SKEW_MAX, wanted, lane_bits_of)


async def absent_lanes(dut, disabled):
    tb = TopBench(dut, seed(), backpressure=0.1)
    cocotb.start_soon(watchdog(dut.clk_i, RUN_BUDGET * len(ABSENT_LANES), "lock cases"))
    failed = {}
    for lane in ABSENT_LANES:
        errors = await absent_lane(dut, tb, lane, disabled)
        if errors:
            failed[lane] = len(errors)
    assert not failed, f"mismatches by absent lane: {failed}"


@cocotb.test()
async def test_lock_without_disabled_lane(dut):
    """A lane 4 clocks ahead of the others, disabled until LOCKED reads 1, is good in every event
    after the write that enables it, with its header at phase -4."""
    await absent_lanes(dut, disabled=True)


@cocotb.test()
async def test_lock_without_crc_bad_lane(dut):
    """A lane 4 clocks ahead of the others, with a CRC error in every frame it sends until
    LOCKED reads 1, is good from its first clean frame on, with its header at phase -4."""
    await absent_lanes(dut, disabled=False)


# DECISION LATENCY ON A LATE LOCK
async def late_lock_latency(dut, disabled):
    """Default settings and RUN as soon as INIT_DONE is set. Lane LATENCY_LANE sends at the
    nominal header and the other 35 lanes 4 clocks after it, so the lock falls on the late
    headers. During the search the lane is disabled or flips a CRC bit in every frame."""
    tb = TopBench(dut, seed(), backpressure=0.0)
    cocotb.start_soon(watchdog(dut.clk_i, RUN_BUDGET, "latency case"))
    lane = LATENCY_LANE
    await tb.reset()
    await tb.wait_init()
    locked = False
    bad = set()

    def lane_frame(n, other):
        if other != lane:
            return LaneFrame(skew=SKEW_MAX)
        if not disabled and not locked:
            bad.add(n)
            return LaneFrame(error="crc")
        return LaneFrame()
    sender = GridSender(tb, tb.rng, cycle() + 30, lane_frame)

    # registers of the search
    addr, shift = (regs.LANE_ENABLE_HI, 32) if lane >= 32 else (regs.LANE_ENABLE_LO, 0)
    enable = link.Register(ALL_LANES)
    slot = link.Register(tb.slot)
    if disabled:
        without = ALL_LANES & ~(1 << lane)
        enable.log(await tb.write(addr, without >> shift & 0xFFFFFFFF), without)
    await tb.set_run(1)
    seen = await wait_locked(tb)
    locked = True
    enabled_at = None
    if disabled:
        enabled_at = await tb.write(addr, ALL_LANES >> shift & 0xFFFFFFFF)
        enable.log(enabled_at, ALL_LANES)
    dut._log.info(f"lane {lane} {'disabled' if disabled else 'with CRC errors'} in the search, LOCKED read at "
                  f"clock {seen}" + (f", enabled at {enabled_at}" if disabled else f", bad frames in slots "
                                     f"{sorted(bad)}"))

    # The frame of the first event starts at its phase -4, before LOCKED can rise, so with CRC
    # errors that event alone keeps one.
    def wanted(n, other):
        return towers.CRC if other == lane and n in bad else GOOD

    def lane_bits_of(n):
        if wanted(n, lane) == GOOD:
            return 0, 0
        return 1 << lane, towers.QF_LANE_ERROR | towers.QF_CRC
    result_args = {"enable": enable, "slot": slot, "prepare_model": events_take(enable, slot)} if disabled else {}
    errors = await finish(dut, tb, sender, result_args, SKEW_MAX, wanted, lane_bits_of)

    slot_of_bcid = {sender.bcid(n): n for n in range(sender.slots)}
    first = slot_of_bcid.get(tb.decisions.seen[0].bcid) if tb.decisions.seen else None
    kept_bad = sorted(n for n in bad if first is not None and n >= first)
    if kept_bad not in ([], [first]):
        text = f"slots {kept_bad} decided with a CRC error on lane {lane}, expected the first ({first}) at most"
        dut._log.error(text)
        errors.append(text)
    return errors


@cocotb.test()
async def test_latency_lane_disabled_in_search(dut):
    """Lane 17 at its nominal header, the other 35 lanes 4 clocks later, lane 17 disabled until
    LOCKED reads 1, default settings: every decision comes the same number of clocks, at most
    120, after the nominal trailer, every lane is good in every event and every event from the
    lock on is decided once."""
    errors = await late_lock_latency(dut, disabled=True)
    assert not errors, f"{len(errors)} mismatches"


@cocotb.test()
async def test_latency_lane_crc_bad_in_search(dut):
    """As test_latency_lane_disabled_in_search, with lane 17 enabled and one CRC bit flipped in
    every frame it sends until LOCKED reads 1: the same latency checks, and only the first event
    decided keeps a CRC error on lane 17."""
    errors = await late_lock_latency(dut, disabled=False)
    assert not errors, f"{len(errors)} mismatches"


# LANES ENABLED AFTER A LOCK WITH NO LANE
UNTIED_L_MIN = 108        # L of lanes enabled after a lock taken with no lane enabled
UNTIED_L_MAX = 126
UNTIED_LEAD = 6           # header before the lock's phase 0, the earliest on-time header
PROBE_EVENT = 2           # event of the lock whose record places phase 0
PROBE_MARGIN = 2          # probe clocks either side of the LOCKED reads
UNTIED_EVENTS = 6         # events with frames before RESYNC
UNTIED_SLOTS = 22         # slots with frames, before RESYNC and after it
LINK_FLAGS = (towers.QF_LANE_ERROR | towers.QF_LATE | towers.QF_CRC | towers.QF_HEADER | towers.QF_LENGTH |
              towers.QF_OVERFLOW)


class LockGrid(GridSender):
    """Frames on the grid of a lock whose first event has crossing ID 0, from slot `first` on."""

    def __init__(self, tb, rng, base, lane_frame, first, slots):
        self.first = first
        super().__init__(tb, rng, base, lane_frame, slots)

    def bcid(self, n):
        return (link.BCID_STEP * n) % self.tb.orbit

    async def _run(self):
        for n in range(self.first, self.slots):
            await self.tb.wait_cycle(self.nominal(n) - QUEUE_LEAD)
            frames = [self.lane_frame(n, lane) for lane in range(N_LANES)]
            self.tb.send_event(n, self.nominal(n), self.bcid(n), physics_towers(self.rng), frames)


async def status_samples(tb, ports, until, budget):
    """Read STATUS back to back until until(status) holds. Returns (sample clock, status) of every
    read, the sample clock being the second clock of its access phase, 2 clocks before pready."""
    reads = []
    start = cycle()
    while cycle() - start < budget:
        status = await tb.read(regs.STATUS)
        done, write, addr = ports.transfers[-1]
        assert (write, addr) == (0, regs.STATUS), f"APB log out of step: {ports.transfers[-1]}"
        reads.append((done - 2, status))
        if until(status):
            return reads
    raise AssertionError(f"STATUS did not reach the awaited value within {budget} clocks")


async def record_of(tb, bcid, budget=2000):
    start = cycle()
    while cycle() - start < budget:
        for _, words in tb.records:
            if (words[0] >> 44) & 0xFFF == bcid:
                return words
        await RisingEdge(tb.dut.clk_i)
    raise AssertionError(f"no record with crossing ID {bcid} within {budget} clocks")


async def probe_phase0(dut, tb, first_low, first_high):
    """Place phase 0 of the lock from the on-time rule alone. Probe lane i sends the frame of event
    PROBE_EVENT with its header UNTIED_LEAD clocks before phase 0 of a first event at
    first_low + i, and the other lanes send nothing. The lanes of headers from phase -6 on are
    good in its record and the earlier ones late, so the first good lane gives phase 0."""
    count = first_high - first_low + 1
    assert count <= N_LANES, f"the LOCKED reads leave {count} clocks open, more than the lanes can probe"
    base = first_low + EVENT_CLKS * PROBE_EVENT
    frames = [LaneFrame(skew=lane - UNTIED_LEAD) if lane < count else LaneFrame(error="missing")
              for lane in range(N_LANES)]
    await tb.wait_cycle(base - UNTIED_LEAD - QUEUE_LEAD)
    assert cycle() < base - UNTIED_LEAD - 2, "too late to queue the probe frames"
    tb.send_event(PROBE_EVENT, base, link.BCID_STEP * PROBE_EVENT, physics_towers(tb.rng), frames)
    words = await record_of(tb, link.BCID_STEP * PROBE_EVENT)
    bad = [lane for lane in range(count) if words[1] >> lane & 1]
    good = [lane for lane in range(count) if lane not in bad]
    dut._log.info(f"probe of phase 0 from {first_low} to {first_high}: lanes {bad} not good, {good} good")
    assert good and bad and bad == list(range(good[0])), (
        f"probe lanes {bad} not good and {good} good, expected the early ones out and the rest good")
    return first_low + good[0]


@cocotb.test()
async def test_latency_after_lock_without_lanes(dut):
    """RUN with every lane disabled locks on no header. The lanes, enabled once LOCKED reads 1,
    send every header 6 clocks before the lock's phase 0 at skew 4, so the nominal header is at
    phase -10: every lane is good and L is 126 in every event. After RESYNC the chip locks on the
    lanes' headers, and every decision comes exactly 120 clocks after the nominal trailer."""
    tb = TopBench(dut, seed(), backpressure=0.0)
    cocotb.start_soon(watchdog(dut.clk_i, RUN_BUDGET, "lock without lanes"))
    ports = ApbLog(dut)
    await tb.reset()
    await tb.wait_init()
    await tb.configure(menu_settings(tb.rng), enable=0)
    enable = link.Register(0)
    slot = link.Register(tb.slot)
    await tb.set_run(1)

    # lock with no lane
    await tb.wait_cycle(cycle() + 300)
    reads = await status_samples(tb, ports, lambda status: status & regs.STATUS_LOCKED, 600)
    searching = [(clock, status) for clock, status in reads[:-1]
                 if status & (regs.STATUS_SEARCHING | regs.STATUS_LOCKED) != regs.STATUS_SEARCHING]
    assert not searching, f"STATUS {searching[0][1]:#x} at clock {searching[0][0]} before LOCKED"
    assert not reads[-1][1] & regs.STATUS_SEARCHING, f"STATUS {reads[-1][1]:#x}: LOCKED and SEARCHING both set"
    assert len(reads) > 1, f"LOCKED set in the first STATUS read, at clock {reads[0][0]}"
    rise_after, rise_by = reads[-2][0], reads[-1][0]
    for addr, value, lanes in ((regs.LANE_ENABLE_LO, ALL_LANES & 0xFFFFFFFF, ALL_LANES & 0xFFFFFFFF),
                               (regs.LANE_ENABLE_HI, ALL_LANES >> 32, ALL_LANES)):
        await tb.write(addr, value)
        enable.log(ports.last_write(addr), lanes)
    tb.enable = ALL_LANES

    # phase 0 from the on-time rule, LOCKED at phase -3
    first = await probe_phase0(dut, tb, rise_after + 1 + PERIOD_LEAD - 1 - PROBE_MARGIN,
                               rise_by + PERIOD_LEAD - 1 + PROBE_MARGIN)
    dut._log.info(f"LOCKED rose after clock {rise_after} and by {rise_by}, the probe puts phase 0 of the first "
                  f"event at {first}, lanes enabled at {[done for done, _ in enable.writes]}")
    assert rise_after < first - (PERIOD_LEAD - 1) <= rise_by, (
        f"phase 0 at {first} from the probe, but LOCKED rose after {rise_after} and by {rise_by}")

    # frames from a slot that the probe's record leaves time for, then RESYNC
    base = first - UNTIED_LEAD - SKEW_MAX
    start = next(n for n in range(PROBE_EVENT + 1, UNTIED_SLOTS)
                 if base + EVENT_CLKS * n - QUEUE_LEAD > cycle() + 2)
    sender = LockGrid(tb, tb.rng, base, lambda n, lane: LaneFrame(skew=SKEW_MAX), start, start + UNTIED_SLOTS)
    resync_slot = start + UNTIED_EVENTS - 1
    await tb.wait_cycle(first + EVENT_CLKS * resync_slot + 30)
    resync = await tb.write(regs.RESYNC, 1)
    dut._log.info(f"frames from slot {start}, nominal headers at phase -{UNTIED_LEAD + SKEW_MAX} of the lock, RESYNC "
                  f"at phase {resync - first - EVENT_CLKS * resync_slot} of slot {resync_slot}")
    await stop_after_frames(tb, sender)

    # model of both runs
    result = check_run(tb, enable=enable, slot=slot, prepare_model=events_take(enable, slot))
    checks = {"model": result.errors}
    if not result.errors:
        checks["counters"] = await check_counters(tb, result)
    segments = split_segments(tb.decisions.seen)
    checks["runs"] = [] if len(segments) == 2 else [f"{len(segments)} runs of decisions, expected 2"]
    segments += [[]] * (2 - len(segments))
    slot_of_bcid = {sender.bcid(n): n for n in range(start, sender.slots)}
    untied = [dec for dec in segments[0] if dec.bcid in slot_of_bcid]
    relocked = segments[1]
    headers = {bcid: sender.nominal(n) for bcid, n in slot_of_bcid.items()}

    # L before and after RESYNC
    before, checks["L before RESYNC"] = nominal_latency(untied, headers, (UNTIED_L_MIN, UNTIED_L_MAX))
    after, checks["L after RESYNC"] = nominal_latency(relocked, headers)
    for name, found, want in (("L before RESYNC", before, UNTIED_L_MAX), ("L after RESYNC", after, LATENCY_L_MAX)):
        if set(found) != {want}:
            checks[name].append(f"decisions {sorted(set(found))} clocks after the nominal trailer, expected {want}")
    dut._log.info(f"L {sorted(set(before))} over {len(before)} events before RESYNC, {sorted(set(after))} over "
                  f"{len(after)} events after it")

    # one decision per slot, every lane good
    untied_slots = [slot_of_bcid[dec.bcid] for dec in untied]
    relocked_slots = [slot_of_bcid.get(dec.bcid) for dec in relocked]
    checks["events"] = []
    if untied_slots != list(range(start, start + UNTIED_EVENTS)):
        checks["events"].append(f"slots {untied_slots} decided before RESYNC, expected {start} to "
                                f"{start + UNTIED_EVENTS - 1}")
    if (None in relocked_slots or len(relocked_slots) < 6
            or relocked_slots != list(range(relocked_slots[0], sender.slots))):
        checks["events"].append(f"slots {relocked_slots} decided after the new lock, expected 6 or more up to slot "
                                f"{sender.slots - 1}, one each")
    checked = set(untied_slots + relocked_slots) - {None}
    checks["verdicts"] = [f"slot {sender.slot_of(exp.phase0)} lane {lane}: model verdict {NAMES[got]}"
                          for exp in result.expected if sender.slot_of(exp.phase0) in checked
                          for lane, got in enumerate(exp.verdicts) if got != GOOD]
    checks["quality words"] = []
    for _, words in tb.records:
        n = slot_of_bcid.get((words[0] >> 44) & 0xFFF)
        if n in checked and words[1] & (ALL_LANES | LINK_FLAGS << 48):
            checks["quality words"].append(f"record of slot {n}: quality word {words[1]:#018x}, expected no lane "
                                           f"bit and no link flag")
    dut._log.info("mismatches by check: " + ", ".join(f"{name} {len(errors)}" for name, errors in checks.items()))
    errors = [text for found in checks.values() for text in found]
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} mismatches"
