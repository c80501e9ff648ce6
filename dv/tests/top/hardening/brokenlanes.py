from collections import Counter
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles

import vytb  # noqa: F401
from vymodel import frames, regs, spy, towers
from vytb.scenario import physics_towers
from vytb.top import EVENT_CLKS, N_LANES, ON_TIME_EARLY, frame_words

WINDOW_FIRST = -ON_TIME_EARLY   # a header from phase -6 on belongs to the event
SPY_VERDICTS = spy.VERDICT_BASE
CAPTURED = 2
NAMES = towers.VERDICT_NAMES


def random_words(rng, count, lane, slot, last_rate, end_last, header_rate=0.1, bcid=None):
    """Words a broken SerDes might deliver: mostly random, some shaped like this lane's header."""
    words = []
    for _ in range(count):
        if rng.random() < header_rate:
            data = frames.make_header(int(rng.integers(0, 4096)) if bcid is None else bcid, slot, lane)
        else:
            data = int(rng.integers(0, 1 << 32))
        words.append((data, bool(rng.random() < last_rate)))
    words[-1] = (words[-1][0], bool(end_last))
    return words


@dataclass
class Chunk:
    start: int
    words: list
    broken: bool
    event: int = None      # sender event of a clean frame


@dataclass
class Delivered:
    clock: int
    last: bool
    broken: bool
    chunk: int


@dataclass
class LanePlan:
    chunks: list = field(default_factory=list)
    omitted: set = field(default_factory=set)


class BrokenPlan:
    """Clean frames on every lane, with broken stretches of words on some lanes.

    The plan is built before RUN. It works out the clock at which every word
    reaches the lane input (one word per clock, tready always high), which
    events each broken stretch touches, and checks the model verdicts against
    the touch and recovery rules of the specification.
    """

    def __init__(self, sc, n_events, skews, towers_of=None):
        self.sc = sc
        self.tb = sc.tb
        self.n_events = n_events
        self.skews = list(skews)
        self.lanes = [LanePlan() for _ in range(N_LANES)]
        self.towers = {k: (towers_of(k) if towers_of else physics_towers(sc.rng)) for k in range(n_events)}
        self.expect = {}          # (event, lane) -> verdict the case was built for
        self.not_good = set()     # (event, lane) that the case leaves without a good frame
        self.broken_lanes = set()
        self.touched = {}         # lane -> set of events

    # STIMULUS
    def phase0(self, k):
        return self.sc.phase0(k)

    def bcid(self, k):
        return (self.sc.bcid0 + 9 * k) % self.tb.orbit

    def frame(self, k, lane, bcid=None, error=None, towers_raw=None):
        raw = self.towers[k] if towers_raw is None else towers_raw
        return frame_words(raw, lane, self.bcid(k) if bcid is None else bcid, self.tb.slot, error)

    def omit(self, lane, events):
        self.lanes[lane].omitted.update(events)

    def add(self, lane, start, words, broken=True, event=None):
        if broken:
            self.broken_lanes.add(lane)
        self.lanes[lane].chunks.append(Chunk(start, list(words), broken, event))

    def expect_verdicts(self, lane, first, verdicts):
        for offset, verdict in enumerate(verdicts):
            self.expect[(first + offset, lane)] = verdict

    def schedule(self):
        tb = self.tb
        for k in range(self.n_events):
            tb.events[k] = (self.phase0(k), self.bcid(k), self.towers[k])
            for lane in range(N_LANES):
                if k not in self.lanes[lane].omitted:
                    self.add(lane, self.phase0(k) + self.skews[lane], self.frame(k, lane), broken=False, event=k)
        for lane, plan in enumerate(self.lanes):
            plan.chunks.sort(key=lambda c: c.start)
            for chunk in plan.chunks:
                tb.lanes.add_words(lane, chunk.start, chunk.words)
            self.touched[lane] = self._touched(lane, self._deliver(plan))

    def _deliver(self, plan):
        out = []
        clock = None
        for index, chunk in enumerate(plan.chunks):
            for offset, (_, last) in enumerate(chunk.words):
                due = chunk.start + offset
                clock = due if clock is None else max(due, clock + 1)
                out.append(Delivered(clock, last, chunk.broken or clock != due, index))
        return out

    def _touched(self, lane, delivered):
        """Events whose window from phase -6 to 74 a broken word reaches, and the event of a
        clean frame that follows a word without tlast."""
        base = self.phase0(0) + WINDOW_FIRST
        events = {(word.clock - base) // EVENT_CLKS for word in delivered if word.broken}
        chunks = self.lanes[lane].chunks
        for before, word in zip(delivered, delivered[1:]):
            if word.chunk != before.chunk and not before.last and not word.broken:
                events.add(chunks[word.chunk].event)
        return events

    # CHECKS
    def sender_index(self, exp):
        return (exp.phase0 - self.phase0(0) + 40) // EVENT_CLKS

    def check_model(self, result, first_broken):
        """Model verdicts against the rules: other lanes and untouched events good, every event
        a case was built for as planned. Returns the verdicts of the touched events."""
        errors = []
        seen = {}
        decided = set()
        for exp in result.expected:
            k = self.sender_index(exp)
            if not 0 <= k < self.n_events:
                continue
            decided.add(k)
            for lane, got in enumerate(exp.verdicts):
                touched = k in self.touched[lane]
                if touched:
                    seen[(k, lane)] = got
                want = self.expect.get((k, lane))
                if want is None and not touched:
                    want = towers.GOOD
                if want is not None and got != want:
                    errors.append(f"event {k} lane {lane}: model verdict {NAMES[got]}, built for {NAMES[want]}"
                                  f"{' (touched)' if touched else ''}")
                if (k, lane) in self.not_good and got == towers.GOOD:
                    errors.append(f"event {k} lane {lane}: model verdict good, built for any other")
        missing = set(range(first_broken, self.n_events)) - decided
        if missing:
            errors.append(f"events {sorted(missing)} were not decided")
        return seen, errors


def record_quality(words):
    return (words[1] >> 48) & 0xFFFF, words[1] & ((1 << N_LANES) - 1)


def summarize(dut, plan, result, seen, spy):
    """Log every touched event's verdict with what the design showed, and the overflow tally."""
    records = {}
    for _, words in plan.tb.records:
        records[(words[0] >> 28) & 0xFFFF] = words
    spy_of = spy.verdicts
    lines = []
    tally = Counter()
    for (k, lane), verdict in sorted(seen.items()):
        exp = next(e for e in result.expected if plan.sender_index(e) == k)
        words = records.get(exp.front.event_num)
        shown = "no record"
        if words is not None:
            flags, lanes = record_quality(words)
            shown = f"record lane bit {lanes >> lane & 1} flags {flags:#06x}"
        spied = spy_of.get(exp.front.event_num)
        if spied is not None:
            shown += f", spy {NAMES[spied[lane]] if spied[lane] < len(NAMES) else spied[lane]}"
        lines.append(f"  event {k} lane {lane}: {NAMES[verdict]} ({shown})")
        tally[NAMES[verdict]] += 1
    dut._log.info("verdicts of the touched events (model, design):\n" + "\n".join(lines))
    dut._log.info(f"touched lane-events by verdict: {dict(tally)}")
    model_overflow = sum(v == towers.OVERFLOW for exp in result.expected for v in exp.verdicts)
    record_overflow = sum(bool(record_quality(w)[0] & towers.QF_OVERFLOW) for _, w in plan.tb.records)
    spy_overflow = sum(v == towers.OVERFLOW for verdicts in spy.verdicts.values() for v in verdicts)
    dut._log.info(f"overflow verdicts: model {model_overflow}, records with the overflow flag "
                  f"{record_overflow}, spy captures {spy_overflow} (of {len(spy.verdicts)} events captured)")
    return tally


class SpySampler:
    """Captures one event after another with ARM and reads its 36 verdict codes and its tag."""

    def __init__(self, tb):
        self.tb = tb
        self.verdicts = {}        # event number -> 36 codes
        self.tags = {}            # event number -> crossing ID
        self.stop = False
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def halt(self):
        self.stop = True
        if self.task is not None:
            await self.task

    async def _run(self):
        tb = self.tb
        while not self.stop:
            await tb.write(regs.SPY_CONTROL, 1)
            while True:
                status = await tb.read(regs.SPY_STATUS)
                if status & CAPTURED:
                    break
                if self.stop:
                    return
                await ClockCycles(tb.dut.clk_i, 12)
            event = await tb.read(regs.SPY_EVENT)
            await tb.write(regs.SPY_ADDR, SPY_VERDICTS)
            words = [await tb.read(regs.SPY_DATA) for _ in range(5)]
            codes = [(words[lane // 10] >> (3 * (lane % 10))) & 7 for lane in range(N_LANES)]
            self.verdicts[event] = codes
            self.tags[event] = (words[4] & 0xFFF, words[4] >> 16, (status >> 16) & 0xFFF)

    def check(self, result):
        errors = []
        by_num = {exp.front.event_num: exp for exp in result.expected}
        for event, codes in sorted(self.verdicts.items()):
            exp = by_num.get(event)
            if exp is None:
                errors.append(f"spy captured event {event}, which was not decided")
                continue
            bcid, tag_event, status_bcid = self.tags[event]
            if (bcid, tag_event, status_bcid) != (exp.bcid, event, exp.bcid):
                errors.append(f"spy event {event}: tag crossing ID {bcid}, event {tag_event}, SPY_STATUS "
                              f"crossing ID {status_bcid}, model crossing ID {exp.bcid}")
            for lane, (got, want) in enumerate(zip(codes, exp.verdicts)):
                if got != want:
                    name = NAMES[got] if got < len(NAMES) else str(got)
                    errors.append(f"spy event {event} (bcid {exp.bcid}) lane {lane}: verdict {name}, "
                                  f"model {NAMES[want]}")
        return errors
