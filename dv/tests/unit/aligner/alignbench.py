import os
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import vytb
from vymodel import frames, link, towers
from vytb import svpack
from vytb.clock import cycle, start_clock, watchdog
from vytb.top import frame_words

PKG = svpack.package()
N_LANES = PKG.params["N_LANES"]
N_ROWS = PKG.params["N_ROWS"]
N_PHI = PKG.params["N_PHI"]
EVENT_CLKS = PKG.params["EVENT_CLKS"]
PHASE_VERDICT = PKG.params["PHASE_VERDICT"]
PHASE_RELEASE = PKG.params["PHASE_RELEASE"]
SKEW_MAX = PKG.params["SKEW_MAX"]
JITTER_MAX = PKG.params["JITTER_MAX"]
ON_TIME_EARLY = PKG.params["ON_TIME_EARLY"]
ON_TIME_LATE = PKG.params["ON_TIME_LATE"]
PERIOD_LEAD = PKG.params["PERIOD_LEAD"]
FRAME_WORDS = PKG.params["FRAME_WORDS"]
TRAILER_WORD = FRAME_WORDS - 1
ALL_LANES = (1 << N_LANES) - 1
LONG = vytb.long_run()
ROW_CTL = PKG["row_ctl_t"]
QUALITY = PKG["quality_t"]
STATS = PKG["link_stats_t"]
LINK_FLAGS = 0x3F  # flags 5:0 come from the lane verdicts
SEARCH_DELAY_MAX = 4  # clocks from the enabling input to searching_o, not given by the specification


def seed():
    return int(os.environ.get("SEED", "1"))


def random_towers(rng):
    """Tower words of one event, with parity errors and saturation bits that the aligner passes on."""
    return frames.random_towers(rng, occupancy=0.7, sat_rate=0.01, parity_rate=0.01)


def pack_row(row_words):
    value = 0
    for phi in range(N_PHI - 1, -1, -1):
        value = (value << 16) | int(row_words[phi])
    return value


def verdict_text(verdicts):
    bad = {lane: towers.VERDICT_NAMES[v] for lane, v in enumerate(verdicts) if v}
    return str(bad) if bad else "all good"


@dataclass
class Expected:
    phase0: int
    bcid: int
    event_num: int
    banks: set
    verdicts: list
    towers: np.ndarray
    optional: bool = False     # the stop fell on its period start, so it may start or not


# VERDICTS
def lane_verdict(lane_frames, phase0, bcid, slot, enabled):
    """The model verdict, with two rules that link.py predates: a header that reaches the lane input
    after phase 71 is not seen, so the lane is late, and a length error shown after phase 71 makes
    the lane late, or header when its header was wrong."""
    frame = link.event_frame(lane_frames, phase0)
    if enabled and frame is not None and frame.header_clock - phase0 > link.COMPLETE_BY:
        return towers.LATE
    try:
        return link.lane_verdict(lane_frames, phase0, bcid, slot, enabled)
    except link.Ambiguous as exc:
        if "length error" not in str(exc):
            raise
    return towers.LATE if link.header_ok(frame, bcid, slot) else towers.HEADER


def event_verdicts(lane_frames, phase0, bcid, slot, enable):
    return [lane_verdict(lane_frames[lane], phase0, bcid, slot, bool(enable >> lane & 1))
            for lane in range(N_LANES)]


# BENCH
class AlignBench:
    """Drives the lanes and control inputs clock by clock and records every output."""

    def __init__(self, dut, budget=60000):
        self.dut = dut
        self.log = dut._log
        self.rng = np.random.default_rng(seed() * 4099 + 7)
        start_clock(dut.clk_i)
        cocotb.start_soon(watchdog(dut.clk_i, budget, "aligner test"))
        self.controls = {"run_i": 0, "resync_i": 0, "lane_enable_i": ALL_LANES, "slot_i": 0,
                         "orbit_i": 3564, "init_done_i": 1, "active_bank_i": 0}
        self.pending = {}          # cycle -> {control: value}
        dut.rst_ni.value = 0
        for name, value in self.controls.items():
            getattr(dut, name).value = value
        dut.lane_tvalid_i.value = 0
        dut.lane_tdata_i.value = 0
        dut.lane_tlast_i.value = 0
        self.queues = [deque() for _ in range(N_LANES)]
        self.taken = [[] for _ in range(N_LANES)]
        self.inputs = {}           # cycle -> control values and reset in that clock
        self.rows = {}             # cycle -> (ctl, towers, quality)
        self.stats = {}            # cycle -> verdicts
        self.status = {}           # cycle -> (locked, searching)
        self.errors = []
        self.in_reset = True
        self.stats_phases = set()
        self.checked_events = 0
        self.search_delays = set()
        self.check_model_geometry()
        cocotb.start_soon(self._run())

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 30:
            self.log.error(text)

    # STIMULUS
    def set_at(self, clock, **values):
        self.pending.setdefault(clock, {}).update(values)

    def set_now(self, **values):
        self.set_at(cycle() + 1, **values)

    def add_words(self, lane, first_clock, words, gaps=None):
        offset = 0
        for index, (data, last) in enumerate(words):
            if gaps:
                offset += gaps.get(index, 0)
            self.queues[lane].append((first_clock + index + offset, data, last))

    def send_event(self, base, bcid, raw, lane_frames):
        for lane in range(N_LANES):
            spec = lane_frames[lane]
            if spec.error == "missing":
                continue
            orbit = self.controls["orbit_i"]
            if spec.error == "bcid_orbit":
                # Same crossing ID modulo ORBIT, but at or above it, so it never matches.
                words = frame_words(raw, lane, bcid + orbit, self.controls["slot_i"])
            else:
                words = frame_words(raw, lane, (bcid + spec.bcid_offset) % orbit, self.controls["slot_i"],
                                    spec.error)
            self.add_words(lane, base + spec.skew, words, spec.gaps)

    def send(self, base, bcid0, count, lane_frame, towers_of=None):
        """lane_frame(k, lane) -> LaneFrame for sender event k with phase 0 at base + 81 k."""
        for k in range(count):
            raw = towers_of(k) if towers_of else random_towers(self.rng)
            self.send_event(base + EVENT_CLKS * k, (bcid0 + 9 * k) % self.controls["orbit_i"], raw,
                            [lane_frame(k, lane) for lane in range(N_LANES)])

    def lanes_idle(self):
        return not any(self.queues)

    # CLOCK LOOP
    async def _run(self):
        dut = self.dut
        shown_before = None
        while True:
            await RisingEdge(dut.clk_i)
            now = cycle()
            for name, value in self.pending.pop(now, {}).items():
                self.controls[name] = value
                getattr(dut, name).value = value
            valid = data = last = 0
            shown = []
            for lane, queue in enumerate(self.queues):
                if queue and queue[0][0] <= now:
                    _, word, is_last = queue[0]
                    valid |= 1 << lane
                    data |= word << (32 * lane)
                    last |= int(is_last) << lane
                    shown.append(lane)
            if (valid, data, last) != shown_before:
                dut.lane_tvalid_i.value = valid
                dut.lane_tdata_i.value = data
                dut.lane_tlast_i.value = last
                shown_before = (valid, data, last)
            await ReadOnly()
            in_reset = self.in_reset
            self.inputs[now] = dict(self.controls, reset=in_reset)
            ready = dut.lane_tready_o.value
            ready = int(ready) if ready.is_resolvable else None
            if in_reset:
                if ready != 0:
                    self.error(f"clock {now}: tready {ready} in reset")
                ready = 0
            elif ready != ALL_LANES:
                self.error(f"clock {now}: tready {ready} outside reset")
                ready = 0 if ready is None else ready
            for lane in shown:
                if ready >> lane & 1:
                    _, word, is_last = self.queues[lane].popleft()
                    self.taken[lane].append((now, word, is_last))
            self._sample(now, in_reset)

    def _sample(self, now, in_reset):
        dut = self.dut
        raw_ctl = dut.row_ctl_o.value
        raw_stats = dut.link_stats_o.value
        raw_status = (dut.locked_o.value, dut.searching_o.value)
        if not (raw_ctl.is_resolvable and raw_stats.is_resolvable and all(v.is_resolvable for v in raw_status)):
            self.error(f"clock {now}: row_ctl_o, link_stats_o, locked_o or searching_o not known")
            return
        ctl = ROW_CTL.unpack(int(raw_ctl))
        stats = STATS.unpack(int(raw_stats))
        self.status[now] = (int(raw_status[0]), int(raw_status[1]))
        if in_reset:
            if ctl["valid"] or stats["valid"] or any(self.status[now]):
                self.error(f"clock {now}: output valid in reset (row {ctl['valid']}, stats {stats['valid']}, "
                           f"locked/searching {self.status[now]})")
            return
        if ctl["valid"]:
            row_towers = dut.row_towers_o.value
            quality = dut.quality_o.value
            if not (row_towers.is_resolvable and quality.is_resolvable):
                self.error(f"clock {now}: row towers or quality not known with a valid row")
                return
            self.rows[now] = (ctl, int(row_towers), QUALITY.unpack(int(quality)))
        if stats["valid"]:
            self.stats[now] = stats["verdict"]

    # RESET
    async def reset(self, clocks=6, keep_words=False):
        """Assert the reset asynchronously and release it at a falling edge."""
        dut = self.dut
        await Timer(700, unit="ps")
        dut.rst_ni.value = 0
        self.in_reset = True
        if not keep_words:
            self.queues = [deque() for _ in range(N_LANES)]
        await ClockCycles(dut.clk_i, clocks)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.in_reset = False
        return cycle() + 1     # first clock out of reset

    async def wait_clock(self, target):
        while cycle() < target:
            await RisingEdge(self.dut.clk_i)

    async def wait_idle(self, extra=EVENT_CLKS + 140):
        while not self.lanes_idle():
            await ClockCycles(self.dut.clk_i, 10)
        await ClockCycles(self.dut.clk_i, extra)

    # CHECKING
    def segment_frames(self, start, end):
        beats = [[b for b in lane if start <= b[0] < end] for lane in self.taken]
        return link.parse_lanes(beats)

    def search_starts(self, start, end):
        starts = []
        previous = 0
        for clock in range(start, end):
            searching = self.status.get(clock, (0, 0))[1]
            if searching and not previous:
                starts.append(clock)
            previous = searching
        return starts

    def first_locked(self, start, end):
        for clock in range(start, end):
            if self.status.get(clock, (0, 0))[0]:
                return clock
        return None

    def predict(self, frames, q0, slot, enable, orbit, locked_rise):
        """The lock of a search from q0. A failed search restarts after its decision, which the
        specification does not place, so every restart from q = 324 to q = 410 is allowed."""
        starts = [q0]
        for _ in range(3):
            failed = []
            for start in starts:
                lock = link.predict_lock(frames, start, slot, enable, orbit)
                if lock.locked:
                    if locked_rise is None or lock.locked_rise == locked_rise or len(starts) == 1:
                        return lock
                else:
                    failed.extend(start + link.RECORD_END + d for d in range(0, 87))
            if not failed:
                break
            starts = sorted(set(failed))
        return None

    def check_segment(self, start, end, event_num=0, expect_lock=True):
        """Check every output from clock start (first clock out of reset) to end."""
        frames = self.segment_frames(start, end)
        searches = self.search_starts(start, end)
        expected = []
        last_release = None
        for index, q0 in enumerate(searches):
            ins = self.inputs[q0]
            self._check_search_start(q0, start, last_release)
            if not ins["run_i"] or not ins["init_done_i"]:
                self.error(f"search started at clock {q0} with RUN {ins['run_i']} and "
                           f"INIT_DONE {ins['init_done_i']}")
            next_search = searches[index + 1] if index + 1 < len(searches) else end
            rise = self.first_locked(q0, next_search)
            lock = self.predict(frames, q0, ins["slot_i"], ins["lane_enable_i"], ins["orbit_i"], rise)
            if lock is None:
                if rise is None and end < q0 + link.START_MIN + EVENT_CLKS:
                    self.log.info(f"search from clock {q0} cut by the end of the run at {end}")
                    continue
                if rise is not None or expect_lock:
                    self.error(f"search from clock {q0}: the model finds no lock, locked_o rises at {rise}")
                continue
            first = lock.first_event
            cancel = self._cancel_clock(q0, lock.first_period)
            if cancel is not None:
                self._check_cancel(q0, cancel, rise, next_search)
                continue
            self._check_status(q0, lock, rise, next_search)
            events, stop = self._events_of(frames, lock, first, next_search, ins, event_num)
            event_num += len(events)
            expected.extend(events)
            if events:
                last_release = events[-1].phase0 + PHASE_RELEASE + N_ROWS - 1
            self.log.info(f"search from clock {q0}: lock count {lock.count}, phase 0 at {first} "
                          f"(q {first - q0}), crossing ID {lock.first_bcid}, {len(events)} events, "
                          f"stop at {stop}")
        if expect_lock and not searches:
            self.error(f"no search between clocks {start} and {end}")
        self._compare(expected, start, end)
        return event_num

    def _check_search_start(self, q0, start, last_release):
        """A search starts once RUN and INIT_DONE are high and no event is being released."""
        enabled = start
        for clock in range(q0, start - 1, -1):
            c = self.inputs[clock]
            if not (c["run_i"] and c["init_done_i"]):
                enabled = clock + 1
                break
        if last_release is not None:
            enabled = max(enabled, last_release + 1)
        delay = q0 - enabled
        self.search_delays.add(delay)
        if not 0 <= delay <= SEARCH_DELAY_MAX:
            self.error(f"search at clock {q0}, {delay} clocks after RUN, INIT_DONE and the end of the last "
                       f"release allowed it (at {enabled})")

    def _cancel_clock(self, q0, period_start):
        """First clock of the search with RUN clear or RESYNC, up to the period start of the first event."""
        for clock in range(q0, period_start + 1):
            c = self.inputs.get(clock)
            if c is None or not c["run_i"] or c["resync_i"]:
                return clock
        return None

    def _check_cancel(self, q0, cancel, rise, end):
        c = self.inputs.get(cancel)
        if c is None:
            return
        if rise is not None:
            self.error(f"search from {q0} stopped at {cancel}, but locked_o rises at {rise}")
        if not c["run_i"]:
            low = [clock for clock in range(cancel, min(cancel + 40, end)) if not self.status[clock][1]]
            if not low or low[0] - cancel > SEARCH_DELAY_MAX:
                self.error(f"RUN cleared at {cancel} during the search from {q0}, searching_o low at "
                           f"{low[:1]}")
            else:
                self.log.info(f"RUN clear during the search: searching_o low {low[0] - cancel} clocks later")
        else:
            self.error(f"RESYNC during a search is not checked by this bench (clock {cancel})")

    def _row0_seen(self, exp):
        return exp.phase0 + PHASE_RELEASE in self.rows

    def _check_status(self, q0, lock, rise, end):
        period_start = lock.first_period
        if rise != lock.locked_rise:
            self.error(f"locked_o rises at {rise}, expected {lock.locked_rise} (clock after the period start "
                       f"of the first event at {period_start})")
        for clock in range(q0, min(lock.locked_rise + 1, end)):
            locked, searching = self.status.get(clock, (None, None))
            want = (0, 1) if clock < lock.locked_rise else (1, 0)
            if (locked, searching) != want:
                self.error(f"clock {clock}: locked/searching {(locked, searching)}, expected {want} "
                           f"(search from {q0}, period start at {period_start})")
                break

    def _events_of(self, frames, lock, first, end, ins, event_num):
        """Events of one lock: from phase 0 at first until RUN clear or RESYNC takes effect at a
        period start."""
        stop = None
        for clock in range(first - PERIOD_LEAD + 1, end):
            c = self.inputs.get(clock)
            if c is None:
                break
            if not c["run_i"] or c["resync_i"]:
                stop = clock
                break
        events = []
        p = first
        n = event_num
        orbit = ins["orbit_i"]
        while p + PHASE_RELEASE < end and (stop is None or p - PERIOD_LEAD <= stop):
            optional = stop is not None and p - PERIOD_LEAD == stop
            c = self.inputs.get(p + PHASE_VERDICT, ins)
            bcid = (lock.first_bcid + 9 * ((p - first) // EVENT_CLKS)) % orbit
            try:
                verdicts = event_verdicts(frames, p, bcid, c["slot_i"], c["lane_enable_i"])
            except link.Ambiguous as exc:
                self.error(f"event with phase 0 at {p}: stimulus outside the specified timing ({exc})")
                verdicts = [towers.LATE] * N_LANES
            raw = link.event_towers(frames, p, verdicts)
            banks = {self.inputs.get(p + PHASE_RELEASE + d, ins)["active_bank_i"] for d in (-1, 0)}
            exp = Expected(p, bcid, n, banks, verdicts, raw, optional)
            if optional:
                started = self._row0_seen(exp)
                self.log.info(f"stop at the period start of the event at {p}: "
                              f"{'released' if started else 'not started'}")
                if not started:
                    break
            events.append(exp)
            n += 1
            p += EVENT_CLKS
        return events, stop

    def _compare(self, expected, start, end):
        by_clock = {}
        for exp in expected:
            for row in range(N_ROWS):
                by_clock[exp.phase0 + PHASE_RELEASE + row] = (exp, row)
        for clock in sorted(c for c in self.rows if start <= c < end):
            if clock not in by_clock:
                ctl = self.rows[clock][0]
                self.error(f"clock {clock}: row {ctl['row']} of event {ctl['tag']['event_num']} released, "
                           f"no release due")
        bad_events = 0
        for exp in expected:
            errors = []
            for row in range(N_ROWS):
                clock = exp.phase0 + PHASE_RELEASE + row
                if clock >= end:
                    break
                got = self.rows.get(clock)
                if got is None:
                    errors.append(f"row {row} not released at clock {clock}")
                    break
                ctl, row_towers, quality = got
                tag = ctl["tag"]
                want = {"valid": 1, "first": int(row == 0), "last": int(row == N_ROWS - 1), "row": row}
                have = {k: ctl[k] for k in want}
                if have != want:
                    errors.append(f"row control {have}, expected {want}")
                if tag["bcid"] != exp.bcid or tag["event_num"] != exp.event_num & 0xFFFF \
                        or tag["bank"] not in exp.banks:
                    errors.append(f"row {row} tag {tag}, expected crossing ID {exp.bcid}, event "
                                  f"{exp.event_num}, bank in {sorted(exp.banks)}")
                want_towers = pack_row(exp.towers[row])
                if row_towers != want_towers:
                    lanes = [lane for lane in range(N_LANES)
                             if (row_towers >> (32 * lane)) & 0xFFFFFFFF != (want_towers >> (32 * lane)) & 0xFFFFFFFF]
                    errors.append(f"row {row} towers differ in lanes {lanes}")
                flags, lanes = towers.link_quality(exp.verdicts)
                if quality["lanes"] != lanes or quality["flags"] & LINK_FLAGS != flags:
                    errors.append(f"row {row} quality lanes {quality['lanes']:#011x} flags "
                                  f"{quality['flags']:#06x}, expected {lanes:#011x} {flags:#04x}")
                if len(errors) >= 4:
                    break
            pulses = [c for c in self.stats if exp.phase0 + PHASE_VERDICT <= c < exp.phase0 + PHASE_VERDICT + EVENT_CLKS]
            window_closed = exp.phase0 + PHASE_VERDICT + EVENT_CLKS <= end
            if len(pulses) > 1 or (window_closed and not pulses):
                errors.append(f"{len(pulses)} link_stats_o pulses from phase {PHASE_VERDICT} to "
                              f"{PHASE_VERDICT + EVENT_CLKS - 1}, expected 1")
            elif pulses:
                self.stats_phases.add(pulses[0] - exp.phase0)
                if self.stats[pulses[0]] != exp.verdicts:
                    errors.append(f"link_stats_o {verdict_text(self.stats[pulses[0]])}, expected "
                                  f"{verdict_text(exp.verdicts)}")
            if errors:
                bad_events += 1
                if bad_events <= 6:
                    self.error(f"event {exp.event_num} (phase 0 at {exp.phase0}, crossing ID {exp.bcid}, "
                               f"verdicts {verdict_text(exp.verdicts)}): " + "; ".join(errors[:4]))
            self.checked_events += 1
        first_window = min((e.phase0 for e in expected), default=end)
        for clock in self.stats:
            if start <= clock < end and not any(
                    e.phase0 + PHASE_VERDICT <= clock < e.phase0 + PHASE_VERDICT + EVENT_CLKS for e in expected):
                self.error(f"clock {clock}: link_stats_o pulse with no event (first event phase 0 {first_window})")
        if len(self.stats_phases) > 1:
            self.error(f"link_stats_o pulses at phases {sorted(self.stats_phases)}, not one fixed phase")
        self.expected = expected

    def check_model_geometry(self):
        model = (frames.FRAME_WORDS, link.SKEW_MAX, link.JITTER_MAX, link.ON_TIME_EARLY, link.ON_TIME_LATE,
                 link.PERIOD_LEAD, link.PHASE_VERDICT, link.PHASE_RELEASE)
        package = (FRAME_WORDS, SKEW_MAX, JITTER_MAX, ON_TIME_EARLY, ON_TIME_LATE, PERIOD_LEAD, PHASE_VERDICT,
                   PHASE_RELEASE)
        assert model == package, f"model timebase {model} differs from the package {package}"

    def expect_verdicts(self, wanted):
        """wanted(exp) -> list of 36 verdicts (None for don't care); the model must agree."""
        for exp in self.expected:
            want = wanted(exp)
            if want is None:
                continue
            for lane, (got, w) in enumerate(zip(exp.verdicts, want)):
                if w is not None and got != w:
                    self.error(f"event with phase 0 at {exp.phase0} lane {lane}: model verdict "
                               f"{towers.VERDICT_NAMES[got]}, test built for {towers.VERDICT_NAMES[w]}")
                    return

    def finish(self, what="test"):
        self.log.info(f"{self.checked_events} events checked, link_stats_o at phase(s) "
                      f"{sorted(self.stats_phases)}, searching_o {sorted(self.search_delays)} clocks after "
                      f"it was allowed")
        assert self.checked_events > 0, "no event checked"
        assert not self.errors, f"{len(self.errors)} mismatches in {what}"
