import random
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import vytb  # noqa: F401
from vymodel import regs, spy
from vytb.clock import cycle
from vytb.scenario import Scenario, hot_pair_towers, hot_settings, menu_settings, physics_towers, seed, spread_skews
from vytb.top import (EVENT_CLKS, N_ROWS, PHASE_DECISION, RELEASE_LAST, RELEASE_ROW0, LaneFrame, assert_clean,
                      check_run, counter_addresses)

LAST_ROW = N_ROWS - 1
SPY_ARMED = 1
SPY_CAPTURED = 2
SPY_WAIT_MAX = 4 + EVENT_CLKS   # setup, three wait clocks, then up to one event


# APB TRANSFER LOG
class ApbLog:
    """Setup and completion clock of every APB transfer, as seen at the top's ports."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []       # (setup clock, completion clock, write, address, data)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        setup = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            select = dut.apb_psel.value
            if not select.is_resolvable or not int(select):
                setup = None
                continue
            if not int(dut.apb_penable.value):
                setup = cycle()
                continue
            ready = dut.apb_pready.value
            if not ready.is_resolvable or not int(ready):
                continue
            write = int(dut.apb_pwrite.value)
            data = dut.apb_pwdata.value if write else dut.apb_prdata.value
            data = int(data) if data.is_resolvable else None
            self.transfers.append((setup, cycle(), write, int(dut.apb_paddr.value), data))
            setup = None

    def last(self, write, addr):
        setup, done, was_write, was_addr, data = self.transfers[-1]
        assert (was_write, was_addr) == (write, addr), f"APB log out of step: {self.transfers[-1]}"
        return setup, done, data


async def read_timed(tb, log, addr):
    """(setup clock, completion clock, value) of one register read."""
    value = await tb.read(addr)
    setup, done, data = log.last(0, addr)
    assert data == value, f"read of {addr:#06x}: {value:#x} returned, {data} at the port"
    return setup, done, value


async def write_lead(tb, log):
    """Clocks from the start of a write request at a rising edge to the clock that completes it."""
    leads = set()
    for _ in range(3):
        start = cycle() + 4
        await tb.wait_cycle(start)
        await tb.write(regs.COUNTER_CLEAR, 1)
        leads.add(log.last(1, regs.COUNTER_CLEAR)[1] - start)
    assert len(leads) == 1, f"write completion varies by {sorted(leads)} clocks"
    return leads.pop()


async def wait_new_decision(tb, count, budget=2000):
    for _ in range(budget):
        if len(tb.decisions.seen) > count:
            return tb.decisions.seen[count]
        await RisingEdge(tb.dut.clk_i)
    raise AssertionError(f"no decision within {budget} clocks")


# COUNTER CLEAR AT THE COUNTING PHASES
# Every clear lands at a phase of event E4, the fifth event of a run. E4 counts
# its lane errors at phases 74 to 82, E3 its towers at 139 to 170 (58 to 89 of
# E4), and E2 its decision at 181 to 184 and its room check at 182 to 186
# (19 to 24 of E4). Each group is hit on its first phase, inside its range and
# one clock after its last phase.
CLEAR_PHASES = [19, 20, 23, 25, 58, 74, 82, 83, 90]
RANGE_EVENT = {"lane": 4, "tower": 3, "decision": 2, "drop": 2}
RUN_EVENTS = 6                  # E0 to E5 decided, RUN cleared at phase 30 of E5


def clear_settings():
    """Hot towers set and release one mask bit each event, and the throttle vetoes for every cause.
    The item buckets are only just deep enough for the rule of the interface, so an accept leaves
    them short for the next event and no-eligible-item vetoes come on every seed."""
    s = hot_settings()
    s.cost_base = 1000
    s.cost_per_tower = 0
    for item in range(32):
        s.bucket[item].credit = 400
        s.bucket[item].depth = 1400
    s.bucket[32].credit = 380
    s.bucket[32].depth = 3000
    s.rule[0].enable = 1
    s.rule[0].max_accepts = 1
    s.rule[0].window = 2
    return s


CLEAR_LANE_ERRORS = {3: "crc", 9: "missing", 20: "short", 27: "slot"}


def busy_level(k):
    # every seventh event, so that busy falls on different events of each run
    return int(k % 7 == 2)


@cocotb.test()
async def test_counter_clear_at_counting_phases(dut):
    """COUNTER_CLEAR on the first phase, inside and one clock after the last phase of the
    counting range of every counter group, with lane errors, parity, saturation, masks, vetoes
    and dropped records in flight: every counter read after the run matches the model from the
    clear on, a clear on the first phase keeps the event, one after the last phase removes it,
    and one inside keeps or removes the event's figures for the whole group."""
    await clear_at_phases(dut, CLEAR_PHASES)


async def clear_at_phases(dut, phases):
    """One run per phase, each with the clear at that phase of E4 and every counter read after
    E5: the checks of test_counter_clear_at_counting_phases. Returns for each run the phase, the
    clear clock and, per group, whether the boundary event stayed counted (None where the rule
    fixes it)."""
    sc = Scenario(dut, backpressure=0.0, budget=3000 + 2700 * len(phases))
    log = ApbLog(dut)
    tb = sc.tb
    hold = [False]
    pause_rng = random.Random(7)
    tb.sink.set_pause_generator(iter(lambda: hold[0] or pause_rng.random() < 0.3, None))
    await sc.start(clear_settings())
    lead = await write_lead(tb, log)
    skews = spread_skews(sc.rng)

    def lane_frame(k, lane):
        return LaneFrame(skew=skews[lane], error=CLEAR_LANE_ERRORS.get(lane))
    busy_changes = []

    async def drive_busy():
        k = 0
        while True:
            await tb.wait_cycle(sc.phase0(k) + 102)
            dut.daq_busy_i.value = busy_level(k)
            busy_changes.append((cycle(), busy_level(k)))
            k += 1
    cocotb.start_soon(drive_busy())

    def busy_of(decision_cycle):
        level = 0
        for at, value in busy_changes:
            if at <= decision_cycle - 3:
                level = value
        return level

    runs = []
    run_starts = []
    for phase in phases:
        # frames for the search and six events from the next sender event on
        k_first = (cycle() - sc.base) // EVENT_CLKS + 1
        sc.n_sent = k_first
        sc.send(16, lane_frame, towers_of=lambda k: hot_pair_towers(sc.rng, k))
        hold[0] = True
        seen = len(tb.decisions.seen)
        run_starts.append(await sc.run_at(k_first, 20))
        first = await wait_new_decision(tb, seen)
        e0 = first.cycle - PHASE_DECISION
        target = e0 + 4 * EVENT_CLKS + phase
        await tb.wait_cycle(target - lead)
        await tb.write(regs.COUNTER_CLEAR, 1)
        clear = log.last(1, regs.COUNTER_CLEAR)[1]
        assert clear == target, f"clear completed at clock {clear}, planned {target}"
        await tb.wait_cycle(e0 + 5 * EVENT_CLKS + 30 - lead)
        await tb.set_run(0)
        hold[0] = False
        await tb.wait_cycle(e0 + 5 * EVENT_CLKS + PHASE_DECISION + 20)
        read_start = cycle()
        got = {}
        for addr in counter_addresses():
            got[addr] = await tb.read(addr)
        late = [d.cycle for d in tb.decisions.seen if d.cycle > read_start - 10]
        assert not late, f"decisions at {late} during the counter reads"
        runs.append((phase, e0, clear, read_start, got))
        dut._log.info(f"clear at phase {phase} of E4 (E0 at {e0}), counters read from clock {read_start}")

    await tb.drain(stop=False)
    result = check_run(tb, busy_of=busy_of, search_starts=run_starts)
    assert_clean(dut, result)

    errors = []
    moved = set()
    report = []
    figures = [regs.event_counts(exp.verdicts, exp.cond, exp.masks_set, exp.masks_released, exp.result, dropped)
               for exp, dropped in zip(result.expected, result.dropped)]
    events = [(exp.phase0, add) for exp, add in zip(result.expected, figures)]
    for phase, e0, clear, read_start, got in runs:
        options, open_events = regs.allowed_after_clear(events, (clear,), read_start)
        decided = [exp for exp in result.expected if e0 <= exp.phase0 < read_start]
        assert len(decided) == RUN_EVENTS, (f"run with the clear at phase {phase}: {len(decided)} events "
                                            f"decided, {RUN_EVENTS} planned")
        outcome = {}
        seen = {}
        for group, offset in RANGE_EVENT.items():
            exp = decided[offset]
            add = figures[result.expected.index(exp)]
            addrs = regs.counter_groups()[group]
            assert any(add[a] for a in addrs), (f"clear at phase {phase}: E{offset} has no figure in the "
                                                    f"{group} group, so the clear could not be seen")
            rule = regs.counted_after_clear(exp.phase0, clear, group)
            outcome[group] = {True: "kept", False: "cleared", None: "either"}[rule]
            seen[group] = (clear - exp.phase0, rule)
        for group, sets in options.items():
            moved.update(a for a, v in sets[0].items() if v)
            bad = regs.clear_mismatch(sets, got)
            if len(open_events[group]) == 1:
                # with one open event, set 0 leaves it out and set 1 counts it
                fits = [index for index, values in enumerate(sets)
                        if all(got[addr] == value for addr, value in values.items())]
                if fits in ([0], [1]):
                    seen[group] = (seen[group][0], bool(fits[0]))
            if not bad:
                continue
            errors.append(f"clear at phase {phase} of E4 (clock {clear}), {group} counters: "
                          + "; ".join(bad[:6]) + (f" (or one of {len(sets) - 1} other choices)"
                                                  if len(sets) > 1 else ""))
        dut._log.info(f"clear at phase {phase} of E4: boundary events {outcome}, open events "
                      f"{ {g: [p - e0 for p in v] for g, v in open_events.items() if v} }, "
                      f"EVENTS_DECIDED {got[regs.EVENTS_DECIDED]}, LANE_ERR[3][crc] "
                      f"{got[regs.lane_err(3, 2)]}, PARITY_ERRORS {got[regs.PARITY_ERRORS]}, "
                      f"RECORDS_DROPPED {got[regs.RECORDS_DROPPED]}")
        report.append((phase, clear, seen))
    for text in errors:
        dut._log.error(text)

    kinds = {"length": regs.lane_err(20, 0), "header": regs.lane_err(27, 1), "crc": regs.lane_err(3, 2),
             "late": regs.lane_err(9, 4), "parity": regs.PARITY_ERRORS, "saturated": regs.SATURATED_TOWERS,
             "masks set": regs.MASKS_SET, "masks released": regs.MASKS_RELEASED,
             "decided": regs.EVENTS_DECIDED, "accepted": regs.EVENTS_ACCEPTED,
             "dropped": regs.RECORDS_DROPPED}
    kinds.update({f"veto {cause}": regs.veto(cause) for cause in range(4)})
    still = sorted(name for name, addr in kinds.items() if addr not in moved)
    still += ["item fired"] if not any(regs.item_fired(i) in moved for i in range(32)) else []
    still += ["item accepted"] if not any(regs.item_accepted(i) in moved for i in range(32)) else []
    assert not still, f"counters never certain to be above zero after a clear: {still}"
    assert not errors, f"{len(errors)} counter groups differ from the model after COUNTER_CLEAR"
    return report


# COUNTER CLEAR AT EVERY COUNTING PHASE
# The phases of E4 at which a clear meets each phase of a counting range: every
# phase of the lane range itself, the tower range of E3 one event earlier and the
# decision and room-check ranges of E2 two events earlier. The ci seed takes a
# sample and the long seeds share the rest, so that together they hit every phase.
EVERY_PHASE = sorted({first + offset - EVENT_CLKS * (4 - RANGE_EVENT[group])
                      for group, (first, last) in regs.COUNT_PHASES.items() for offset in range(last - first + 1)})
CI_SAMPLE = [21, 22, 24, 60, 73, 77, 79, 89]
LONG_CFG = Path(__file__).resolve().parent / "long" / "test.cfg"


def long_seeds():
    for line in LONG_CFG.read_text().splitlines():
        key, _, value = line.partition("=")
        if key.strip() == "seeds":
            return [int(text) for text in value.split(",")]
    raise AssertionError(f"no seeds in {LONG_CFG}")


def phase_share(run_seed):
    """Clear phases of E4 for one seed."""
    seeds = long_seeds()
    rest = [phase for phase in EVERY_PHASE if phase not in CI_SAMPLE]
    if run_seed in seeds:
        return rest[seeds.index(run_seed)::len(seeds)]
    return CI_SAMPLE


@cocotb.test()
async def test_counter_clear_at_every_counting_phase(dut):
    """COUNTER_CLEAR at every phase of the counting range of every counter group, a sample on
    the ci seed and the rest shared by the long seeds: every counter matches the model from the
    clear on, the boundary event counted whole or not at all in each group, and the phases at
    which each group kept and cleared the boundary event are reported."""
    assert set(CI_SAMPLE) <= set(EVERY_PHASE)
    shares = [phase_share(s) for s in long_seeds()] + [CI_SAMPLE]
    assert sorted(p for share in shares for p in share) == EVERY_PHASE, "the seeds do not share every phase once"
    for group, (first, last) in regs.COUNT_PHASES.items():
        hit = {p + EVENT_CLKS * (4 - RANGE_EVENT[group]) for share in shares for p in share}
        assert set(range(first, last + 1)) <= hit, f"{group} phases {first} to {last} not all hit"

    phases = phase_share(seed())
    dut._log.info(f"seed {seed()}: clears at phases {phases} of E4")
    report = await clear_at_phases(dut, phases)
    names = {True: "kept", False: "cleared", None: "either"}
    for group in regs.COUNT_PHASES:
        hits = sorted((seen[group][0], seen[group][1]) for _, _, seen in report
                      if regs.COUNT_PHASES[group][0] <= seen[group][0] <= regs.COUNT_PHASES[group][1])
        dut._log.info(f"{group} group, range {regs.COUNT_PHASES[group]}: clear at phase "
                      + ", ".join(f"{p} {names[v]}" for p, v in hits))
        kept = [p for p, v in hits if v is True]
        cleared = [p for p, v in hits if v is False]
        if kept and cleared and max(kept) > min(cleared):
            dut._log.warning(f"{group} group kept the event after a clear at phase {max(kept)} and cleared it "
                             f"after one at phase {min(cleared)}, so it does not count at one fixed phase")


# SPY READS ACROSS A CAPTURE
# Read start phases relative to phase 0 of the captured event. Rows are released
# at phases 75 to 138.
SPY_READ_PHASES = [57, 74, 75, 76, 102, RELEASE_LAST - 1, RELEASE_LAST, RELEASE_LAST + 1, RELEASE_LAST + 12]
ERROR_LANES = [2, 5, 8, 12, 14, 18, 22, 27, 31, 34]
PROBES = [spy.row_addr(0, 0), spy.row_addr(0, 35), spy.row_addr(30, 12), spy.row_addr(LAST_ROW, 35),
          spy.VERDICT_BASE, spy.VERDICT_BASE + 2, spy.TAG]


def spy_blocks(phase):
    """Blocks of consecutive words read from the given start phase: the row being released
    then, the verdicts and tag, the last row and row 0."""
    row = min(max(phase - RELEASE_ROW0, 0), LAST_ROW)
    return [(spy.row_addr(row, 11), 3), (spy.VERDICT_BASE, 5), (spy.row_addr(LAST_ROW, 33), 3), (0, 2)]


async def read_blocks(tb, log, blocks, start=None):
    """Read each block after one SPY_STATUS read, the first read of the first block set up
    at about clock start and followed by one more: (data reads, status reads, SPY_ADDR errors)."""
    reads = []
    polls = []
    addr_errors = []
    for index, (first, count) in enumerate(blocks):
        _, done, status = await read_timed(tb, log, regs.SPY_STATUS)
        polls.append((done, status))
        await tb.write(regs.SPY_ADDR, first)
        if index == 0 and start is not None:
            await tb.wait_cycle(start - 1)
        for offset in range(count):
            setup, done, value = await read_timed(tb, log, regs.SPY_DATA)
            reads.append((setup, done, (first + offset) % regs.SPY_WORDS, value))
            if index == 0 and offset == 0:
                _, done, status = await read_timed(tb, log, regs.SPY_STATUS)
                polls.append((done, status))
        after = await tb.read(regs.SPY_ADDR)
        if after != (first + count) % regs.SPY_WORDS:
            addr_errors.append(f"SPY_ADDR {after} after {count} reads from {first}")
    return reads, polls, addr_errors


async def wait_captured(tb, log, budget=400):
    """Poll SPY_STATUS: (completion clock of the first read with CAPTURED, status, every status read)."""
    polls = []
    for _ in range(budget):
        _, done, status = await read_timed(tb, log, regs.SPY_STATUS)
        polls.append((done, status))
        if status & SPY_CAPTURED:
            return done, status, polls
    raise AssertionError(f"CAPTURED not set within {budget} status reads")


@cocotb.test()
async def test_spy_reads_across_capture(dut):
    """SPY_DATA reads started at phases 57 to 150 of the captured event, before, during and after
    the release of its rows: a read done before the release returns the previous capture, one
    started after CAPTURED is seen the new capture, one in between the old or the new word and
    never back to old once new, every read is answered within one event, SPY_ADDR advances by
    one per read, and SPY_STATUS shows ARMED or CAPTURED alone, CAPTURED not before the last
    row is released."""
    sc = Scenario(dut, backpressure=0.2, budget=3000 + 600 * len(SPY_READ_PHASES) + 2000)
    log = ApbLog(dut)
    tb = sc.tb
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    pick = random.Random(11)
    n_events = 16 + 5 * len(SPY_READ_PHASES)
    lane_errors = {(k, lane): pick.choice([None, "crc", "missing", "slot"])
                   for k in range(n_events) for lane in ERROR_LANES}
    sc.send(n_events, lambda k, lane: LaneFrame(skew=skews[lane], error=lane_errors.get((k, lane))),
            towers_of=lambda k: physics_towers(sc.rng, parity_rate=0.002))
    await sc.run_at(0, 30)
    first = await wait_new_decision(tb, 0)
    p0_first = first.cycle - PHASE_DECISION
    bcid_first = first.bcid

    # a first capture, the previous content of the first round
    await tb.write(regs.SPY_CONTROL, regs.SPY_CONTROL_ARM)
    _, status, _ = await wait_captured(tb, log)
    first_capture = status >> 16 & 0xFFF

    rounds = []
    status_errors = []
    for index, phase in enumerate(SPY_READ_PHASES):
        mode = index % 2
        m = (cycle() + 10 - p0_first) // EVENT_CLKS + 1
        p0 = p0_first + EVENT_CLKS * m
        bcid = (bcid_first + 9 * m) % 3564
        if mode:
            await tb.write(regs.SPY_BCID, bcid)
            armed = await tb.write(regs.SPY_CONTROL, regs.SPY_CONTROL_ARM | regs.SPY_CONTROL_MODE)
        else:
            # armed during the release of the event before, so it waits for this one
            await tb.wait_cycle(p0 + 2)
            armed = await tb.write(regs.SPY_CONTROL, regs.SPY_CONTROL_ARM)
        reads = []
        for addr in PROBES:
            if cycle() + 20 > p0 + min(phase, RELEASE_ROW0) - 10:
                break
            await tb.write(regs.SPY_ADDR, addr)
            setup, done, value = await read_timed(tb, log, regs.SPY_DATA)
            reads.append((setup, done, addr, value))
        during, polls, addr_errors = await read_blocks(tb, log, spy_blocks(phase), start=p0 + phase)
        reads += during
        _, status, more_polls = await wait_captured(tb, log)
        polls += more_polls
        captured = min(c for c, s in polls if s & SPY_CAPTURED)
        status_errors += [f"round {index}: SPY_STATUS {s:#x} at phase {c - p0} after ARM at phase {armed - p0}"
                          for c, s in polls if s & 3 not in (SPY_ARMED, SPY_CAPTURED)]
        status_errors += [f"round {index}: CAPTURED read at phase {c - p0}, before the last row is released"
                          for c, s in polls if s & SPY_CAPTURED and c < p0 + RELEASE_LAST]
        _, _, event_word = await read_timed(tb, log, regs.SPY_EVENT)
        after, _, more_errors = await read_blocks(tb, log, spy_blocks(phase)[:2])
        reads += after
        status_errors += [f"round {index}: {text}" for text in addr_errors + more_errors]
        rounds.append(dict(phase=phase, mode=mode, p0=p0, bcid=bcid, armed=armed, captured=captured,
                           status=status, event_word=event_word, reads=reads))
        dut._log.info(f"round {index}: reads from phase {phase} of the event at {p0} (MODE {mode}), "
                      f"CAPTURED seen at phase {captured - p0}, read clocks "
                      f"{[(s - p0, d - p0) for s, d, _, _ in during[:2]]}")

    await tb.drain()
    result = check_run(tb)
    assert_clean(dut, result)
    by_p0 = {exp.phase0: exp for exp in result.expected}
    matches = [exp for exp in result.expected if exp.bcid == first_capture]
    assert matches, f"first capture has crossing ID {first_capture}, which was not decided"
    first_exp = matches[0]
    old_words = spy.event_image(result.model.lane_frames, first_exp.phase0, first_exp.verdicts, first_exp.bcid,
                                first_exp.front.event_num)

    errors = list(status_errors)
    weak = []
    spanned = 0
    for index, r in enumerate(rounds):
        exp = by_p0.get(r["p0"])
        assert exp is not None and exp.bcid == r["bcid"], f"round {index}: no event decided at {r['p0']}"
        if (r["status"] >> 16 & 0xFFF, r["event_word"]) != (exp.bcid, exp.front.event_num):
            errors.append(f"round {index}: SPY_STATUS {r['status']:#x} and SPY_EVENT {r['event_word']}, "
                          f"model crossing ID {exp.bcid} and event {exp.front.event_num}")
        new_words = spy.event_image(result.model.lane_frames, exp.phase0, exp.verdicts, exp.bcid,
                                    exp.front.event_num)
        differ = sum(old_words[a] != new_words[a] for _, _, a, _ in r["reads"])
        if 2 * differ < len(r["reads"]):
            weak.append(f"round {index}: {differ} of {len(r['reads'])}")
        seen_new = {}
        open_reads = []
        for setup, done, addr, got in sorted(r["reads"]):
            old, new = old_words[addr], new_words[addr]
            where = f"round {index}: word {addr} read at phases {setup - r['p0']} to {done - r['p0']}"
            if done - setup > SPY_WAIT_MAX:
                errors.append(f"{where} waited {done - setup} clocks, at most {SPY_WAIT_MAX} allowed")
            if done <= r["p0"] + RELEASE_ROW0 - 1:
                allowed = {old}
            elif setup >= r["captured"]:
                allowed = {new}
            else:
                allowed = {old, new}
                spanned += 1
                open_reads.append((setup - r["p0"], done - r["p0"], addr,
                                   "same" if old == new else ("new" if got == new else "old")))
            if got not in allowed:
                errors.append(f"{where} is {got:#010x}; previous capture {old:#010x}, new {new:#010x}, "
                              f"CAPTURED seen at phase {r['captured'] - r['p0']}")
            elif got == old and old != new and seen_new.get(addr):
                errors.append(f"{where} is the previous capture again after reading the new one")
            if got == new and old != new:
                seen_new[addr] = True
        dut._log.info(f"round {index}: CAPTURED seen at phase {r['captured'] - r['p0']}, reads between the "
                      f"release start and then (setup, done, word, value): {open_reads}")
        old_words = new_words
    for text in errors[:30]:
        dut._log.error(text)
    assert spanned >= len(SPY_READ_PHASES), f"only {spanned} reads fell between the release start and CAPTURED"
    assert not weak, f"too few read words differ between the two captures: {weak}"
    assert not errors, f"{len(errors)} spy reads or status values outside the specified outcomes"
