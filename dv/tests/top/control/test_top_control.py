import copy

import cocotb
import numpy as np

import vytb  # noqa: F401
from run_changes.livesearch import ApbLog, ExactWriter
from vymodel import frames, regs, spy, towers
from vytb.clock import cycle
from vytb.scenario import LONG, Scenario, hot_pair_towers, hot_settings, menu_settings, physics_towers, spread_skews
from vytb.top import (EVENT_CLKS, N_LANES, N_ROWS, PHASE_DECISION, RELEASE_ROW0, LaneFrame, assert_clean,
                      check_run, counter_addresses, wait_decisions, write_at)

GOOD = towers.GOOD


def sender_index(sc, phase0):
    return (phase0 - sc.base + 40) // EVENT_CLKS


# COUNTER CLEAR
async def check_counters_after_clear(tb, result, clear_done):
    """Counters read after a clear that completed in clock clear_done, against the model. The
    testbench sees the end of the write one clock late at most, so the clock before counts too."""
    events = [(exp.phase0, regs.event_counts(exp.verdicts, exp.cond, exp.masks_set, exp.masks_released,
                                             exp.result, dropped))
              for exp, dropped in zip(result.expected, result.dropped)]
    options, open_events = regs.allowed_after_clear(events, (clear_done - 1, clear_done))
    got = {addr: await tb.read(addr) for addr in counter_addresses()}
    errors = []
    for group, sets in options.items():
        bad = regs.clear_mismatch(sets, got)
        if bad:
            errors.append(f"{group} counters after the clear at clock {clear_done}: " + "; ".join(bad[:6])
                          + (f" (or {len(sets) - 1} other choices)" if len(sets) > 1 else ""))
    splits = {group: len(phases) for group, phases in open_events.items()}
    return errors, got, splits


CLEAR_PHASES = [7, 32, 52, 112, 130, 175, 180, 185] if LONG else [32, 112, 175]


@cocotb.test()
async def test_counter_clear_in_flight(dut):
    """COUNTER_CLEAR while events arrive, release and are decided: every counter read back
    afterwards holds exactly the figures the model counts from the clear on."""
    sc = Scenario(dut, backpressure=0.6, budget=9000 * len(CLEAR_PHASES) + 4000)
    skews = spread_skews(sc.rng)
    for phase in CLEAR_PHASES:
        sc.tb.clear()
        sc.n_sent = 0
        await sc.start(hot_settings())
        tb = sc.tb
        n_sent = 11
        sc.send(n_sent, lambda k, lane: LaneFrame(
            skew=skews[lane], error="crc" if lane == 3 else ("missing" if lane == 9 and k % 2 else None)),
            towers_of=lambda k: hot_pair_towers(sc.rng, k))
        await sc.run_at(0, 10)
        first = await wait_decisions(tb, 1)
        # the event two after the first decided one is well inside the run
        target_p0 = first.cycle - PHASE_DECISION + 2 * EVENT_CLKS
        done = await write_at(tb, regs.COUNTER_CLEAR, 1, target_p0 + phase)
        await tb.drain()
        result = check_run(tb)
        assert_clean(dut, result)
        errors, got, splits = await check_counters_after_clear(tb, result, done)
        for text in errors:
            dut._log.error(text)
        in_flight = [(e.phase0, done - e.phase0) for e in result.expected
                     if 0 <= done - e.phase0 <= PHASE_DECISION + 15]
        dut._log.info(f"clear at phase {done - target_p0} of the event with phase 0 at {target_p0}: events in "
                      f"flight at phases {[p for _, p in in_flight]}, {len(result.expected)} decided, "
                      f"EVENTS_DECIDED {got[regs.EVENTS_DECIDED]}, MASKS_SET {got[regs.MASKS_SET]}, "
                      f"PARITY_ERRORS {got[regs.PARITY_ERRORS]}, open events per group {splits}")
        assert not errors, f"{len(errors)} counter groups differ after COUNTER_CLEAR at phase {phase}"
        assert got[regs.EVENTS_DECIDED] < len(result.expected), "the clear removed no decision"


# LANE ENABLES AND SLOT WHILE LOCKED
class LiveSettings:
    """LANE_ENABLE and SLOT as written during a run, and the values each event takes."""

    def __init__(self, enable, slot):
        self.initial = {"enable": enable, "slot": slot}
        self.writes = {"enable": [], "slot": []}

    def log(self, name, done, value):
        self.writes[name].append((done, value))

    def for_event(self, name, phase0):
        values = regs.live_values(self.writes[name], phase0, self.initial[name])
        if len(values) != 1:
            raise AssertionError(f"{name} written within phases 72 to 74 of the event at {phase0}: "
                                 f"the test must keep out of that window")
        return values.pop()


class LiveBench:
    """The bench as the model sees it, with the enable and slot of the event being modelled."""

    def __init__(self, tb, live):
        self._tb = tb
        self._live = live
        self.enable = live.initial["enable"]
        self.slot = live.initial["slot"]

    def __getattr__(self, name):
        return getattr(self._tb, name)


def with_live_settings(live):
    def prepare(model):
        model.bench = LiveBench(model.bench, live)
        plain = model.event

        def event(phase0, *args, **kwargs):
            model.bench.enable = live.for_event("enable", phase0)
            model.bench.slot = live.for_event("slot", phase0)
            return plain(phase0, *args, **kwargs)
        model.event = event
    return prepare


SLOT_A = 5
SLOT_B = 11
SLOT_C = 2
ALL = (1 << N_LANES) - 1


async def live_run(dut, plan, slot_of, wanted, n_sent=22):
    """Lock, write LANE_ENABLE and SLOT as planned ((sender event, phase, register, value) in
    order), and check every event against the model with the values the settled rule gives."""
    sc = Scenario(dut, backpressure=0.2, budget=12000)
    await sc.start(menu_settings())
    tb = sc.tb
    skews = spread_skews(sc.rng)
    skews = [max(s, 1) for s in skews]
    skews[0] = 0
    for k in range(n_sent):
        tb.slot = slot_of(k)
        sc.send(1, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb.slot = SLOT_A
    live = LiveSettings(tb.enable, SLOT_A)
    await sc.run_at(0, 20)
    first = await wait_decisions(tb, 1)
    k0 = sender_index(sc, first.cycle - PHASE_DECISION)
    assert k0 < plan[0][0], f"first event decided is sender event {k0}"
    enable_now = ALL
    for k, phase, name, value in plan:
        if name == "enable":
            # LO on the target, then HI only where it changes, logged as the value it makes
            done = await write_at(tb, regs.LANE_ENABLE_LO, value & 0xFFFFFFFF, sc.phase0(k) + phase)
            enable_now = (enable_now & ~0xFFFFFFFF) | (value & 0xFFFFFFFF)
            live.log(name, done, enable_now)
            if value >> 32 != enable_now >> 32:
                done_hi = await tb.write(regs.LANE_ENABLE_HI, value >> 32)
                enable_now = value
                live.log(name, done_hi, enable_now)
                assert (done_hi - sc.phase0(k) - 74) * (done - sc.phase0(k) - 74) > 0, \
                    "the two enable writes fall on both sides of phase 74"
        else:
            done = await write_at(tb, regs.SLOT, value, sc.phase0(k) + phase)
            live.log(name, done, value)
        dut._log.info(f"{name} {value:#x} written at phase {done - sc.phase0(k)} of sender event {k}")
    status = await tb.read(regs.STATUS)
    assert status & regs.STATUS_LOCKED, f"STATUS {status:#x}: lock lost after enable and slot writes"
    await tb.drain()
    result = check_run(tb, prepare_model=with_live_settings(live))
    seen = set()
    for exp in result.expected:
        k = sender_index(sc, exp.phase0)
        seen.add(k)
        for lane, got in enumerate(exp.verdicts):
            want = wanted(k, lane) if k < n_sent else None
            assert want is None or got == want, (f"sender event {k} lane {lane}: model verdict "
                                                 f"{towers.VERDICT_NAMES[got]}, test built for "
                                                 f"{towers.VERDICT_NAMES[want]}")
    planned = {k for k, _, _, _ in plan}
    assert set(range(min(planned), max(planned) + 2)) <= seen, f"events decided: {sorted(seen)}"
    assert_clean(dut, result)
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions, the lock was not kept"


@cocotb.test()
async def test_lane_enable_while_locked(dut):
    """Lane enables written while locked, before and after phase 74 of events: each event takes
    them at its phase 74, the lock is kept, and every lane off for one event is fine."""
    plan = [
        (8, 30, "enable", ALL & ~((1 << 4) | (1 << 17))),     # lanes 4 and 17 off from event 8
        (8, 100, "enable", ALL & ~(1 << 17)),                   # lane 4 back from event 9 (phase 19)
        (10, 68, "enable", ALL & ~((1 << 17) | (1 << 30))),    # lane 30 off from event 10
        (10, 78, "enable", ALL),                               # all back from event 11
        (12, 50, "enable", ALL & ~(1 << 33)),                  # lane 33 off for event 12 only
        (12, 80, "enable", ALL),
        (14, 10, "enable", 0),                                 # every lane off for event 14
        (14, 78, "enable", ALL),                               # back for event 15
    ]

    def wanted(k, lane):
        if (k == 8 and lane in (4, 17) or k in (9, 10) and lane == 17 or k == 10 and lane == 30
                or k == 12 and lane == 33 or k == 14):
            return towers.DISABLED
        return GOOD
    await live_run(dut, plan, lambda k: SLOT_A, wanted, n_sent=18)


@cocotb.test()
async def test_slot_while_locked(dut):
    """SLOT written while locked: on an event whose headers have arrived (phase 40), after phase 74,
    early in an event (phase 2, among the headers of skewed lanes), and to a wrong value for two
    events. Each event takes SLOT at its phase 74 for every lane, and the lock is kept."""
    plan = [
        (8, 40, "slot", SLOT_B),      # event 8 carries slot B on every lane
        (10, 78, "slot", SLOT_C),     # slot C from event 11
        (13, 35, "slot", SLOT_A),     # wrong slot for events 13 and 14
        (14, 83, "slot", SLOT_C),     # right again from event 15, written at its phase 2
    ]

    def slot_of(k):
        return SLOT_A if k < 8 else (SLOT_B if k < 11 else SLOT_C)

    def wanted(k, lane):
        return towers.HEADER if k in (13, 14) else GOOD
    await live_run(dut, plan, slot_of, wanted, n_sent=18)


# RESYNC DURING A SEARCH
RESYNC_QS = list(range(20, 400, 37)) if LONG else [40, 120, 200, 300, 370]


@cocotb.test()
async def test_resync_during_search(dut):
    """RESYNC at several points of a lock search (before window A, in A, in B, before the
    records close and after the lock is decided): each restarts the search, SEARCHING stays
    set, and the lock comes from the last restart."""
    sc = Scenario(dut, backpressure=0.2, budget=3000 + 500 * len(RESYNC_QS) + 4000)
    await sc.start(menu_settings())
    tb = sc.tb
    skews = spread_skews(sc.rng)
    n_sent = 16 + 6 * len(RESYNC_QS)
    sc.send(n_sent, lambda k, lane: LaneFrame(skew=skews[lane]))
    start = await sc.run_at(0, 37)
    await tb.wait_cycle(start + 8)
    polls = []
    for q in RESYNC_QS:
        assert not tb.decisions.seen, f"decision at {tb.decisions.seen[0].cycle} before the last RESYNC"
        while cycle() < start + q - 12:
            polls.append((cycle(), await tb.read(regs.STATUS)))
        start = await write_at(tb, regs.RESYNC, 1, start + q)
        dut._log.info(f"RESYNC at q about {q}, done at {start}")
        for _ in range(3):
            polls.append((cycle(), await tb.read(regs.STATUS)))
    bad = [(clock, status) for clock, status in polls
           if not status & regs.STATUS_SEARCHING or status & regs.STATUS_LOCKED]
    assert not bad, f"STATUS read {bad[0][1]:#x} at clock {bad[0][0]} during the search ({len(bad)} reads)"
    await tb.drain()
    result = check_run(tb, search_starts=[start])
    assert_clean(dut, result)
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions"
    dut._log.info(f"{len(polls)} STATUS reads during the searches, lock {result.lock.first_event - start} "
                  f"clocks after the last RESYNC")


# SPY READS WHILE ARMED
SPY_ARMED = 1
SPY_CAPTURED = 2
SPY_PROBES = [0, 64 * 10 + 5, 64 * 27 + 17, 64 * (N_ROWS - 1) + 35, spy.VERDICT_BASE, spy.VERDICT_BASE + 3, spy.TAG]


async def spy_read(tb, addr):
    """One SPY_DATA read of addr: (clock the read started, clock it completed, value)."""
    await tb.write(regs.SPY_ADDR, addr)
    begin = cycle()
    value = await tb.read(regs.SPY_DATA)
    return begin, cycle(), addr, value


async def wait_spy(tb, mask, value, budget=600):
    for _ in range(budget):
        status = await tb.read(regs.SPY_STATUS)
        if status & mask == value:
            return status
    raise AssertionError(f"SPY_STATUS never matched {value:#x} under {mask:#x}")


@cocotb.test()
async def test_spy_read_while_armed(dut):
    """Spy buffer reads while armed: before the captured event starts its release every word is
    the previous capture, during that release a row word is old or new, and once CAPTURED sets
    every word is the new capture."""
    sc = Scenario(dut, backpressure=0.0, budget=30000)
    await sc.start(menu_settings())
    tb = sc.tb
    skews = spread_skews(sc.rng)
    errors = {5: "crc", 14: "missing"}
    sc.send(60, lambda k, lane: LaneFrame(skew=skews[lane], error=errors.get(lane) if k % 2 else None),
            towers_of=lambda k: physics_towers(sc.rng, parity_rate=0.003))
    await sc.run_at(0, 40)
    await wait_decisions(tb, 2)
    await tb.write(regs.SPY_CONTROL, regs.SPY_CONTROL_ARM)
    old_status = await wait_spy(tb, SPY_CAPTURED, SPY_CAPTURED)
    old_bcid = old_status >> 16 & 0xFFF

    # arm for a crossing ID eight events ahead
    last = tb.decisions.seen[-1]
    ahead = 8
    target_bcid = (last.bcid + 9 * ahead) % 3564
    target_p0 = last.cycle - PHASE_DECISION + EVENT_CLKS * ahead
    await tb.write(regs.SPY_BCID, target_bcid)
    armed = await tb.write(regs.SPY_CONTROL, regs.SPY_CONTROL_ARM | regs.SPY_CONTROL_MODE)
    status = await tb.read(regs.SPY_STATUS)
    assert status & 3 == SPY_ARMED, f"SPY_STATUS {status:#x} right after ARM"
    before = []
    for addr in SPY_PROBES:
        before.append(await spy_read(tb, addr))
    assert before[-1][1] < target_p0 + RELEASE_ROW0, "reads before the capture ran into its release"
    status = await tb.read(regs.SPY_STATUS)
    assert status & 3 == SPY_ARMED, f"SPY_STATUS {status:#x} while armed, before the capture"

    # reads that start during the release of the captured event
    await tb.wait_cycle(target_p0 + RELEASE_ROW0 + 2)
    during = [await spy_read(tb, 64 * 2 + 3)]
    await tb.wait_cycle(target_p0 + RELEASE_ROW0 + 30)
    during.append(await spy_read(tb, 64 * 50 + 7))
    await wait_spy(tb, SPY_CAPTURED | SPY_ARMED, SPY_CAPTURED)
    new_status = await tb.read(regs.SPY_STATUS)
    after = []
    for addr in SPY_PROBES:
        after.append(await spy_read(tb, addr))
    await tb.drain()
    result = check_run(tb)
    assert_clean(dut, result)

    def capture_of(bcid, what):
        match = [exp for exp in result.expected if exp.bcid == bcid]
        assert match, f"{what}: crossing ID {bcid} was not decided"
        exp = match[0]
        return exp, spy.event_image(result.model.lane_frames, exp.phase0, exp.verdicts, exp.bcid,
                                    exp.front.event_num)
    old_exp, old_words = capture_of(old_bcid, "first capture")
    new_exp, new_words = capture_of(new_status >> 16 & 0xFFF, "capture while armed")
    assert new_exp.bcid == target_bcid and new_exp.phase0 == target_p0, (
        f"captured crossing ID {new_exp.bcid} (phase 0 at {new_exp.phase0}), armed for {target_bcid} at {target_p0}")
    bad = []
    for begin, end, addr, got in before:
        if got != old_words[addr]:
            bad.append(f"armed, before the capture: word {addr} read at {begin} to {end} is {got:#010x}, "
                       f"previous capture {old_words[addr]:#010x}, new {new_words[addr]:#010x}")
    for begin, end, addr, got in during:
        if got not in (old_words[addr], new_words[addr]):
            bad.append(f"during the capture: word {addr} read at {begin} to {end} is {got:#010x}, neither "
                       f"{old_words[addr]:#010x} nor {new_words[addr]:#010x}")
    for begin, end, addr, got in after:
        if got != new_words[addr]:
            bad.append(f"after CAPTURED: word {addr} is {got:#010x}, new capture {new_words[addr]:#010x}")
    for text in bad:
        dut._log.error(text)
    differ = sum(old_words[a] != new_words[a] for _, _, a, _ in before)
    dut._log.info(f"previous capture crossing ID {old_bcid}, new {new_exp.bcid} armed at {armed}, release "
                  f"from {target_p0 + RELEASE_ROW0}; {differ} of {len(before)} probe words differ between "
                  f"the two; reads during the release: "
                  f"{[(b - target_p0, e - target_p0, 'new' if g == new_words[a] else 'old') for b, e, a, g in during]}")
    assert differ >= len(SPY_PROBES) - 2, "the probe words do not tell the two captures apart"
    assert not bad, f"{len(bad)} spy words differ from the settled outcome"


# BANK COPY AT A RELEASE START
# Copy clock of each commit, as a phase of the event it meets. At 75 the copy falls in the clock
# of that event's row 0 release, and 73 is the last clock from which the event takes the new bank.
COPY_PHASES = [75, 74, 76, 73]
COPY_SPACING = 3          # events between two commits, so the target bank is always free
MARK_TOWER = (30, 36)
MARK_ET = 650             # a jet seed under the first set only


def marked_towers(rng):
    """Physics towers with one isolated tower whose seed passes one bank and not the other."""
    raw = physics_towers(rng, n_jets=3)
    row, phi = MARK_TOWER
    area = (slice(row - 4, row + 5), slice(phi - 4, phi + 5))
    raw[area] = frames.fix_parity(raw[area] & (0xFFFF ^ frames.ET_MASK ^ frames.PARITY_BIT))
    raw[row, phi] = frames.fix_parity(np.array([MARK_ET | (1 << 10)]))[0]
    return raw


def other_bank_settings(s):
    """Thresholds that keep the marked tower from seeding a jet and move the menu's cuts."""
    other = s.copy()
    other.seed_threshold = MARK_ET + 50
    other.jet_cond[0].et = s.jet_cond[0].et + 250
    other.ht_threshold[0] = s.ht_threshold[0] + 40000
    return other


def bank_by_rule(copies, initial, phase0):
    """The set an event carries: the last copy at least 2 clocks before its release start."""
    chosen = initial
    for copy_clock, settings in copies:
        if phase0 + RELEASE_ROW0 >= copy_clock + 2:
            chosen = settings
    return chosen


@cocotb.test()
async def test_commit_copy_at_release_start(dut):
    """COMMIT copies made in the row 0 release clock of an event, in the clock before and after
    it, and two clocks before it: the event keeps the old bank when its release starts in the copy
    clock or the clock after, carries the new one when it starts later, and every later event
    carries the new one."""
    sc = Scenario(dut, backpressure=0.0, budget=16000)
    ports = ApbLog(dut)
    sets = [menu_settings()]
    sets.append(other_bank_settings(sets[0]))
    await sc.start(sets[0])
    tb = sc.tb
    skews = spread_skews(sc.rng)
    sc.send(16 + COPY_SPACING * len(COPY_PHASES), lambda k, lane: LaneFrame(skew=skews[lane]),
            towers_of=lambda k: marked_towers(sc.rng))
    await sc.run_at(0, 10)
    first = await wait_decisions(tb, 1)

    copies = []            # (copy clock, settings)
    targets = []           # (phase 0, copy phase)
    last_copy = tb.settings_log[-1][0] + 1
    for index, phase in enumerate(COPY_PHASES):
        target_p0 = first.cycle - PHASE_DECISION + COPY_SPACING * (index + 1) * EVENT_CLKS
        new = sets[(index + 1) % 2]
        writes = regs.settings_writes(new, tb.settings)
        assert writes, "the two settings sets do not differ in any staging register"
        for addr, value in writes[:-1]:
            await tb.write(addr, value)
        status = await tb.read(regs.STATUS)
        assert not status & regs.STATUS_COMMIT_PENDING, f"STATUS {status:#x}: commit pending before the COMMIT"

        # measure the lag of write_at on the last staging write, then aim the COMMIT. Both are
        # timed by the clock of pready at the ports, since the stamp that the APB driver returns
        # is a clock later on some simulators.
        aim = target_p0 + phase - 1
        trial = aim - 14
        assert cycle() < trial - 6, f"staging writes ran to clock {cycle()}, past the trial write at {trial}"
        addr, value = writes[-1]
        await write_at(tb, addr, value, trial)
        lag = ports.last_write(addr) - trial
        assert cycle() < aim - lag - 6, f"trial write ended at {cycle()}, too late for the COMMIT at {aim}"
        stamp = await write_at(tb, regs.COMMIT, 1, aim - lag)
        done = ports.last_write(regs.COMMIT)
        assert done == aim, (f"COMMIT completed in clock {done} at the ports (driver stamp {stamp}), aimed at "
                             f"{aim} (phase {phase - 1} of the event with phase 0 at {target_p0})")
        assert done > last_copy + 112, (f"COMMIT at {done} is within 112 clocks of the copy at {last_copy}, "
                                        f"the target bank may still be named")
        last_copy = done + 1
        copies.append((last_copy, new.copy()))
        targets.append((target_p0, phase))
        tb.settings = new.copy()
        tb.settings_log.append((done, new.copy()))
        dut._log.info(f"COMMIT done in clock {done} (phase {done - target_p0}, driver stamp {stamp}), copy at "
                      f"phase {last_copy - target_p0} of the event with phase 0 at {target_p0}")
    await tb.drain()

    # every probed event and the one after it must decide or record differently under the two sets
    probes = {p0 + step * EVENT_CLKS for p0, _ in targets for step in (0, 1)}
    contrast = {}

    def prepare(model):
        plain = model.event

        def event(phase0, bcid, event_num, settings, busy=0):
            if phase0 in probes:
                other = sets[1] if settings == sets[0] else sets[0]
                alternative = type(model).event(copy.deepcopy(model), phase0, bcid, event_num, other, busy)
                contrast[phase0] = alternative.result
            return plain(phase0, bcid, event_num, settings, busy)
        model.event = event

    phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
    result = check_run(tb, settings_options=lambda e: [bank_by_rule(copies, sets[0], phase0s[e])],
                       prepare_model=prepare)
    assert_clean(dut, result)
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions"
    by_phase0 = {exp.phase0: (exp, dropped) for exp, dropped in zip(result.expected, result.dropped)}
    for p0 in sorted(probes):
        assert p0 in by_phase0, f"the event with phase 0 at {p0} was not decided"
        exp, dropped = by_phase0[p0]
        alternative = contrast[p0]
        same_decision = (exp.result.accept, exp.result.fired) == (alternative.accept, alternative.fired)
        same_record = dropped or exp.result.record() == alternative.record()
        assert not (same_decision and same_record), (f"the event with phase 0 at {p0} decides and records "
                                                     f"alike under both banks, so the check cannot tell them apart")
    carried = [(phase, sets.index(by_phase0[p0][0].settings), sets.index(by_phase0[p0 + EVENT_CLKS][0].settings))
               for p0, phase in targets]
    dut._log.info(f"copy phase and the set of the event and of the next one: {carried}")


# COMMIT THAT WAITS FOR AN EVENT ON THE OLD BANK
DECIDED_AFTER_RELEASE = 106   # decision pulse after the event's release start
COPY_WAIT_MAX = 109           # copy clock to the latest copy of a commit that completes after it
WAIT_SENT = 22


class StatusReader:
    """STATUS reads that hold the value of a chosen clock. A read holds the value of the second
    clock of its access phase, 2 clocks before its pready."""

    def __init__(self, tb, ports):
        self.tb = tb
        self.ports = ports
        self.lead = None

    async def read(self):
        status = await self.tb.read(regs.STATUS)
        done, write, addr = self.ports.transfers[-1]
        assert (write, addr) == (0, regs.STATUS), f"APB log out of step: {self.ports.transfers[-1]}"
        return done - 2, status

    async def measure(self):
        """Clocks from a read request at a rising edge to its pready, from three reads."""
        leads = set()
        for _ in range(3):
            start = cycle() + 4
            await self.tb.wait_cycle(start)
            held, _ = await self.read()
            leads.add(held + 2 - start)
        assert len(leads) == 1, f"read completion varies by {sorted(leads)} clocks"
        self.lead = leads.pop()

    async def until(self, last):
        """Reads back to back, then one aimed at clock last. Returns (clock held, STATUS) of each."""
        reads = []
        while cycle() + 2 * self.lead < last:
            reads.append(await self.read())
        assert cycle() <= last + 2 - self.lead, f"reads ran past the request for clock {last}"
        await self.tb.wait_cycle(last + 2 - self.lead)
        reads.append(await self.read())
        assert reads[-1][0] == last, f"STATUS read held clock {reads[-1][0]}, aimed at {last}"
        return reads


def copy_by_rule(done, releases):
    """Copy clock of a commit whose write completed at done and whose target bank is named by the
    events released at releases. The copy comes in the clock after the first clock in which the
    commit is pending and none of those events is in flight, up to its decision pulse included."""
    return max([done] + [release + DECIDED_AFTER_RELEASE + 1 for release in releases]) + 1


def bank_of_release(release, copies, initial):
    """Bank an event carries: that of the last copy at least 2 clocks before its release."""
    bank = initial
    for clock, target, _ in copies:
        if release >= clock + 2:
            bank = target
    return bank


def copy_errors(reads, old, new, copy_clock):
    """COMMIT_PENDING and ACTIVE_BANK of the reads around a copy: pending on the old bank up to the
    copy clock, done on the new bank in the clock after it."""
    errors = []
    for clock, status in reads:
        pending = bool(status & regs.STATUS_COMMIT_PENDING)
        bank = int(bool(status & regs.STATUS_ACTIVE_BANK))
        want = (True, old) if clock <= copy_clock else (False, new)
        if (pending, bank) != want:
            errors.append(f"STATUS {status:#x} held at clock {clock}: COMMIT_PENDING {int(pending)} ACTIVE_BANK "
                          f"{bank}, expected {int(want[0])} and {want[1]} for the copy at {copy_clock}")
    return errors


@cocotb.test()
async def test_commit_wait_after_copy(dut):
    """A COMMIT that waits behind a pending one completes 2 clocks after its copy and is itself
    copied no later than 109 clocks after that copy, once the event that carries the old bank is
    decided. COMMIT_PENDING reads 1 and ACTIVE_BANK the old bank up to the copy clock. A second
    pair, with the first copy at phase 74 so that the event released in the next clock keeps the
    old bank, waits the full 109 clocks."""
    sc = Scenario(dut, backpressure=0.0, budget=12000)
    sets = [menu_settings()]
    sets.append(other_bank_settings(sets[0]))
    await sc.start(sets[0])
    tb = sc.tb
    writer = ExactWriter(tb)
    reader = StatusReader(tb, writer.log)
    await writer.measure(regs.COMMIT, 0)
    await reader.measure()
    initial = int(bool((await reader.read())[1] & regs.STATUS_ACTIVE_BANK))
    skews = spread_skews(sc.rng)
    sc.send(WAIT_SENT, lambda k, lane: LaneFrame(skew=skews[lane]), towers_of=lambda k: marked_towers(sc.rng))
    await sc.run_at(0, 10)
    first = await wait_decisions(tb, 1)
    releases = [first.cycle - DECIDED_AFTER_RELEASE + EVENT_CLKS * k for k in range(2 * WAIT_SENT)]
    copies = []            # (copy clock, bank, settings)
    errors = []

    def active():
        return copies[-1][1] if copies else initial

    def expected_copy(done):
        """Copy clock by the rule, and the bank it fills."""
        target = 1 - active()
        last = copies[-1][0] if copies else done
        named = [r for r in releases if r <= last + 1 and bank_of_release(r, copies, initial) == target]
        return copy_by_rule(done, named), target

    async def commit(settings, target_clock=None):
        if settings is not None:
            for addr, value in regs.settings_writes(settings, tb.settings):
                await tb.write(addr, value)
            tb.settings = settings.copy()
        if target_clock is None:
            await tb.write(regs.COMMIT, 1)
            return writer.log.last_write(regs.COMMIT)
        return await writer.write(regs.COMMIT, 1, target_clock)

    # first pair: B pends on the bank that A left, C waits behind B
    done = await commit(sets[1])
    copies.append((*expected_copy(done), sets[1]))
    assert copies[-1][0] == done + 1, f"COMMIT at {done} to a free bank, rule gives the copy at {copies[-1][0]}"
    errors += copy_errors([await reader.read()], None, active(), copies[-1][0])
    done_b = await commit(sets[0])
    copy_b, bank_b = expected_copy(done_b)
    done_c = await commit(None)
    if done_c != copy_b + 2:
        errors.append(f"waiting COMMIT completed at {done_c}, expected 2 clocks after the copy at {copy_b} of the "
                      f"COMMIT at {done_b}")
    copies.append((copy_b, bank_b, sets[0]))
    copy_c, bank_c = expected_copy(done_c)
    assert done_c + 1 < copy_c <= copy_b + COPY_WAIT_MAX, (
        f"rule gives the copy at {copy_c} for a COMMIT at {done_c} after the copy at {copy_b}")
    reads_c = await reader.until(copy_c + 1)
    errors += copy_errors(reads_c, bank_b, bank_c, copy_c)
    copies.append((copy_c, bank_c, sets[0]))

    # second pair: D copied at phase 74 of an event, E right behind it
    for addr, value in regs.settings_writes(sets[1], tb.settings):
        await tb.write(addr, value)
    tb.settings = sets[1].copy()
    release = next(r for r in releases if r - 2 > copy_c + COPY_WAIT_MAX and r - 2 - writer.lead > cycle() + 2)
    done_d = await commit(None, release - 2)
    copy_d, bank_d = expected_copy(done_d)
    assert copy_d == release - 1, f"rule gives the copy at {copy_d} for the COMMIT at {done_d}"
    copies.append((copy_d, bank_d, sets[1]))
    done_e = await commit(None)
    copy_e, bank_e = expected_copy(done_e)
    assert copy_e == copy_d + COPY_WAIT_MAX, f"rule gives the copy at {copy_e} after the copy at {copy_d}"
    reads_e = await reader.until(copy_e + 1)
    errors += copy_errors(reads_e, bank_d, bank_e, copy_e)
    copies.append((copy_e, bank_e, sets[1]))
    dut._log.info(f"copies at {[clock for clock, _, _ in copies]}: COMMIT C done {done_c - copy_b} clocks after "
                  f"copy B and copied {copy_c - copy_b} after it, COMMIT E done {done_e - copy_d} clocks after copy D "
                  f"(phase 74) and copied {copy_e - copy_d} after it; STATUS held at "
                  f"{[clock - copy_b for clock, _ in reads_c]} clocks after copy B and "
                  f"{[clock - copy_d for clock, _ in reads_e]} after copy D")

    # every event carries the set of its bank
    await tb.drain()
    phase0s = [dec.cycle - PHASE_DECISION for dec in tb.decisions.seen]
    result = check_run(tb, settings_options=lambda e: [bank_by_rule([(c, s) for c, _, s in copies], sets[0],
                                                                    phase0s[e])])
    errors += result.errors
    if not result.errors and len(result.segments) != 1:
        errors.append(f"{len(result.segments)} runs of decisions, expected one")
    for text in errors[:30]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} mismatches"
