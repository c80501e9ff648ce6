import copy
import random
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

import vytb  # noqa: F401
from vymodel import clusters, frames, hotmon, link, regs, towers
from vymodel.backend import Backend
from vymodel.front import event_front as model_event_front
from vymodel.record import (EG_WORD0, MHT_PHI_LSB, MHT_PHI_W, REC_WORDS, TAU_WORD0, TOPO_WORD, TRIJET_COUNT_LSB,
                            TRIJET_COUNT_STRIDE, TRIJET_COUNT_W, describe_word)
from vymodel.settings import Settings
from vymodel.sort import calibrated_jets, jet_list
from vymodel.types import EventFront
from vytb.clock import PERIOD_PS, cycle, start_clock

N_LANES = 36
N_ROWS = 64
N_PHI = 72
FRAME_WORDS = N_ROWS + 2  # header, rows, CRC trailer
EVENT_CLKS = 81
SKEW_MAX = 4              # lane budget: header up to this many clocks after its nominal one
JITTER_MAX = 2            # lane budget: header up to this many clocks before its nominal one
LOCK_SPAN = JITTER_MAX + SKEW_MAX
ON_TIME_EARLY = LOCK_SPAN  # earliest on-time header, in clocks before phase 0
ON_TIME_LATE = LOCK_SPAN   # latest on-time header, in clocks after phase 0
PERIOD_LEAD = 4           # period start, in clocks before phase 0
PHASE_TRAILER = 65        # trailer at the lock
PHASE_RELEASE = 75        # release of row 0
RELEASE_LAST = PHASE_RELEASE + N_ROWS - 1
PHASE_DECISION = 181
PHASE_BUSY = PHASE_DECISION - 3   # DAQ busy sampled at the edge that ends this phase
LATENCY_AT_LOCK = PHASE_DECISION - PHASE_TRAILER   # 116, decision after the trailer at the lock
NOMINAL_TRAILER = FRAME_WORDS - 1   # trailer of a clean frame, in clocks after its nominal header
LATENCY_L_MIN = 114       # L, decision after the nominal trailer, with phase 0 at the jitter limit
LATENCY_L_MAX = 120       # L with phase 0 on headers SKEW_MAX late
RECORD_DELAY_MIN = 63     # decision to word 0 of its record, at the earliest
ALL_LANES = (1 << N_LANES) - 1


# LANE DRIVER
class LaneDriver:
    """Presents scheduled words on the 36 lanes and records every word taken.

    A word is presented from its earliest cycle on, after the word before it
    on the same lane has been taken, and held until tready.
    """

    def __init__(self, dut):
        self.dut = dut
        self.queues = [deque() for _ in range(N_LANES)]
        self.taken = [[] for _ in range(N_LANES)]   # (cycle, data, last)
        self.last_drive = None
        dut.lane_split_i.value = 0
        dut.bus_tvalid_i.value = 0
        dut.bus_tdata_i.value = 0
        dut.bus_tlast_i.value = 0

    def add_words(self, lane, first_cycle, words, gaps=None):
        """words is a list of (data, last); gaps maps a word index to idle cycles before it."""
        offset = 0
        for index, (data, last) in enumerate(words):
            if gaps:
                offset += gaps.get(index, 0)
            self.queues[lane].append((first_cycle + index + offset, data, last))

    def pending(self):
        return sum(len(q) for q in self.queues)

    def cut(self, first_cycle):
        """Drop every word scheduled from first_cycle on (pick a clock between frames)."""
        self.queues = [deque(w for w in q if w[0] < first_cycle) for q in self.queues]

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            now = cycle()
            valid = 0
            data = 0
            last = 0
            shown = []
            for lane, queue in enumerate(self.queues):
                if queue and queue[0][0] <= now:
                    _, word, is_last = queue[0]
                    valid |= 1 << lane
                    data |= word << (32 * lane)
                    last |= int(is_last) << lane
                    shown.append(lane)
            drive = (valid, data, last)
            if drive != self.last_drive:
                dut.bus_tvalid_i.value = valid
                dut.bus_tdata_i.value = data
                dut.bus_tlast_i.value = last
                self.last_drive = drive
            if not shown:
                continue
            await ReadOnly()
            ready = dut.bus_tready_o.value
            ready = int(ready) if ready.is_resolvable else 0
            for lane in shown:
                if ready >> lane & 1:
                    _, word, is_last = self.queues[lane].popleft()
                    self.taken[lane].append((now, word, is_last))


class SplitLaneDriver:
    """Drives every lane through its own cocotbext-axi AxiStreamSource on the
    harness's per-lane signals and records the words taken at the top's ports."""

    def __init__(self, dut):
        self.dut = dut
        dut.lane_split_i.value = 1
        self.sources = [AxiStreamSource(AxiStreamBus.from_prefix(dut.g_lane[lane], "s"), dut.clk_i, dut.rst_ni,
                                        reset_active_level=False) for lane in range(N_LANES)]
        for source in self.sources:
            source.log.setLevel("WARNING")
        self.starts = []          # (cycle, lane, words)
        self.taken = [[] for _ in range(N_LANES)]
        self.sent = 0

    def add_words(self, lane, first_cycle, words, gaps=None):
        assert not gaps, "gaps need the packed driver"
        assert all(not last for _, last in words[:-1]) and words[-1][1], "AxiStreamSource frames end on tlast"
        self.starts.append((first_cycle, lane, [w for w, _ in words]))

    def pending(self):
        return len(self.starts) - self.sent + sum(int(not s.empty()) for s in self.sources)

    async def run(self):
        cocotb.start_soon(self._monitor())
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            now = cycle()
            due = [item for item in self.starts if item[0] - 1 == now]
            for _, lane, words in due:
                data = b"".join(w.to_bytes(4, "little") for w in words)
                self.sources[lane].send_nowait(AxiStreamFrame(data))
                self.sent += 1

    async def _monitor(self):
        top = self.dut.u_dut
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            valid = top.lane_tvalid_i.value
            if not valid.is_resolvable or int(valid) == 0:
                continue
            handshake = int(valid) & int(top.lane_tready_o.value)
            if not handshake:
                continue
            data = int(top.lane_tdata_i.value)
            last = int(top.lane_tlast_i.value)
            now = cycle()
            for lane in range(N_LANES):
                if handshake >> lane & 1:
                    self.taken[lane].append((now, (data >> (32 * lane)) & 0xFFFFFFFF, bool(last >> lane & 1)))


# DECISIONS
@dataclass
class Decision:
    cycle: int
    accept: int
    bcid: int
    items: int


class DecisionMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.seen = []
        self.errors = []

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.dec_valid_o)
            await ReadOnly()
            if not dut.dec_valid_o.value.is_resolvable or not int(dut.dec_valid_o.value):
                continue
            values = [dut.dec_accept_o.value, dut.dec_bcid_o.value, dut.dec_items_o.value]
            if not all(v.is_resolvable for v in values):
                self.errors.append(f"cycle {cycle()}: decision fields not known")
                continue
            self.seen.append(Decision(cycle(), int(values[0]), int(values[1]), int(values[2])))


# STIMULUS
@dataclass
class LaneFrame:
    """What a lane sends for one event."""
    skew: int = 0                 # header cycle relative to the sender's phase 0
    error: str = None             # crc, marker, lane, slot, bcid, short, long, notlast, missing
    gaps: dict = None             # word index -> idle cycles before it
    bcid_offset: int = 0


def frame_words(towers_raw, lane, bcid, slot, error=None):
    words = frames.make_frame(towers_raw, lane, bcid, slot)
    if error == "crc":
        words[-1] ^= 1 << 5
    elif error == "marker":
        words[0] = (words[0] & 0x00FFFFFF) | (0xF6 << 24)
        words[-1] = frames.frame_crc(words[:-1])
    elif error == "lane":
        words[0] ^= 1 << 16
        words[-1] = frames.frame_crc(words[:-1])
    elif error == "slot":
        words[0] ^= 1 << 12
        words[-1] = frames.frame_crc(words[:-1])
    if error == "marker_short":
        words[0] = (words[0] & 0x00FFFFFF) | (0x7F << 24)
    out = [(w, i == len(words) - 1) for i, w in enumerate(words)]
    if error in ("short", "marker_short"):
        out = out[:30]
        out[-1] = (out[-1][0], True)
    elif error == "long":
        out = out[:-1] + [(out[-1][0], False), (0x12345678, False), (0x9ABCDEF0, True)]
    elif error == "notlast":
        out[-1] = (out[-1][0], False)
    elif error == "stray":
        out.append((0x5A5A5A5A, False))
    return out


class TopBench:
    def __init__(self, dut, seed=1, backpressure=0.3, split_lanes=False):
        self.dut = dut
        self.log = dut._log
        self.rng = np.random.default_rng(seed)
        start_clock(dut.clk_i)
        dut.rst_ni.value = 0
        dut.daq_busy_i.value = 0
        self.lanes = SplitLaneDriver(dut) if split_lanes else LaneDriver(dut)
        self.decisions = DecisionMonitor(dut)
        bus = Apb4Bus.from_prefix(dut, "apb")
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=5000)
        self.apb.log.setLevel("WARNING")
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "jet"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.sink.log.setLevel("WARNING")
        rnd = random.Random(seed)
        if backpressure > 0:
            self.sink.set_pause_generator(
                iter(lambda: rnd.random() < backpressure, None))
        self.records = []         # (handshake cycle of the last word, words)
        self.record_starts = []   # handshake cycle of word 0 of each record
        self.iso_writes = []      # isolation-table writes, in APB order
        self.slot = 0
        self.orbit = 3564
        self.enable = ALL_LANES
        self.events = {}          # sender event index -> (phase 0 cycle, bcid, towers)
        self.settings = Settings.default()
        self.settings_log = []    # (cycle the commit write finished, Settings)
        self.run_log = []         # (cycle the CONTROL write finished, run value)
        self.resync_log = []      # cycles at which RESYNC writes finished
        self.errors = []
        cocotb.start_soon(self.lanes.run())
        cocotb.start_soon(self.decisions.run())
        self.last_word_cycles = []   # clock of every last-word handshake, sampled in that clock
        cocotb.start_soon(self._collect_records())
        cocotb.start_soon(self._watch_last_words())

    async def _watch_last_words(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.jet_tlast)
            while True:
                await ReadOnly()
                if not (dut.jet_tlast.value.is_resolvable and int(dut.jet_tlast.value)):
                    break
                if int(dut.jet_tvalid.value) and int(dut.jet_tready.value):
                    self.last_word_cycles.append(cycle())
                await RisingEdge(dut.clk_i)

    async def _collect_records(self):
        while True:
            frame = await self.sink.recv()
            data = bytes(frame.tdata)
            words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(len(data) // 8)]
            end = int(frame.sim_time_end) // PERIOD_PS - 1
            self.record_starts.append(int(frame.sim_time_start) // PERIOD_PS - 1)
            self.records.append((end, words))

    def clear(self, keep_stimulus=False):
        """Forget the stimulus and observations of a previous run (before a reset)."""
        if not keep_stimulus:
            self.lanes.queues = [deque() for _ in range(N_LANES)]
            self.events = {}
        self.lanes.taken = [[] for _ in range(N_LANES)]
        self.decisions.seen = []
        self.decisions.errors = []
        self.records = []
        self.record_starts = []
        self.iso_writes = []
        self.last_word_cycles = []
        self.settings = Settings.default()
        self.settings_log = []
        self.run_log = []
        self.resync_log = []

    # RESET AND REGISTERS
    async def reset(self, cycles=8):
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def write(self, addr, value):
        await self.apb.write(addr, value)
        done = cycle()
        if addr == regs.RESYNC and value & 1:
            self.resync_log.append(done)
        return done

    async def read(self, addr):
        data = await self.apb.read(addr)
        return int.from_bytes(data, "little")

    async def write_iso(self, kind, eta_bin, et_bin, threshold):
        """Write one isolation threshold (kind clusters.EG or clusters.TAU) and log it for the model."""
        start = cycle()
        done = await self.write(clusters.iso_window_addr(kind, eta_bin, et_bin), threshold)
        self.iso_writes.append(IsoWrite(kind, eta_bin, et_bin, threshold & clusters.THRESHOLD_MAX, start, done))
        return done

    async def wait_init(self, budget=20000):
        for _ in range(budget // 8):
            if await self.read(regs.STATUS) & regs.STATUS_INIT_DONE:
                return
        raise AssertionError("INIT_DONE not set")

    async def configure(self, settings=None, slot=0, enable=ALL_LANES, orbit=3564):
        self.slot = slot
        self.enable = enable
        self.orbit = orbit
        if orbit != 3564:
            await self.write(regs.ORBIT, orbit)
        await self.write(regs.SLOT, slot)
        await self.write(regs.LANE_ENABLE_LO, enable & 0xFFFFFFFF)
        await self.write(regs.LANE_ENABLE_HI, enable >> 32)
        if settings is not None:
            await self.commit(settings)

    async def commit(self, settings):
        for addr, value in regs.settings_writes(settings, self.settings):
            await self.write(addr, value)
        done = await self.write(regs.COMMIT, 1)
        self.settings_log.append((done, settings.copy()))
        self.settings = settings.copy()

    async def set_run(self, value):
        done = await self.write(regs.CONTROL, int(value))
        self.run_log.append((done, int(value)))
        return done

    # STIMULUS
    def send_event(self, index, base, bcid, towers_raw, lane_frames=None):
        """Schedule the frames of sender event `index` with nominal phase 0 at base."""
        self.events[index] = (base, bcid, towers_raw)
        for lane in range(N_LANES):
            spec = lane_frames[lane] if lane_frames else LaneFrame()
            if spec.error == "missing":
                continue
            words = frame_words(towers_raw, lane, (bcid + spec.bcid_offset) % self.orbit, self.slot, spec.error)
            self.lanes.add_words(lane, base + spec.skew, words, spec.gaps)

    async def wait_cycle(self, target):
        while cycle() < target:
            await RisingEdge(self.dut.clk_i)

    async def drain(self, extra=400, stop=True):
        """Wait for every scheduled word, clear RUN, then wait for the last decision and record."""
        while self.lanes.pending():
            await ClockCycles(self.dut.clk_i, 20)
        await ClockCycles(self.dut.clk_i, 100)
        if stop:
            await self.set_run(0)
        await ClockCycles(self.dut.clk_i, EVENT_CLKS + PHASE_DECISION + extra)


# MODEL RUN
@dataclass
class IsoWrite:
    kind: int
    eta_bin: int
    et_bin: int
    value: int
    start: int                # clock the transfer was issued
    done: int                 # clock of its pready

    @property
    def addr(self):
        return clusters.iso_table_addr(self.kind, self.eta_bin, self.et_bin)


# The testbench stamps a transfer with the clock it was issued in and the clock
# of pready. Both are widened by one clock before the table rules are applied.
TABLE_MARGIN = 1
RELEASE_ROW0 = PHASE_RELEASE


def table_write_bounds(writes, phase0):
    """(writes an event must see, writes it may see) of an event with phase 0 at phase0."""
    must = sum(1 for w in writes if w.done + TABLE_MARGIN < phase0 + RELEASE_ROW0)
    may = sum(1 for w in writes if w.start - TABLE_MARGIN <= phase0 + PHASE_DECISION)
    return must, may


@dataclass
class Expected:
    phase0: int
    bcid: int
    verdicts: list
    front: EventFront
    result: object
    settings: Settings
    cond: object = None
    masks_set: int = 0
    masks_released: int = 0


class TopModel:
    """Runs the reference model over what the lanes actually delivered."""

    def __init__(self, bench):
        self.bench = bench
        self.lane_frames = link.parse_lanes(bench.lanes.taken)
        self.hot = hotmon.HotMonitor()
        self.backend = Backend()
        self.manual = np.zeros((N_ROWS, N_PHI), dtype=bool)
        self.hot_clears = []      # clocks at which a HOT_CLEAR write completed
        self.slot = None          # link.Register of a run that writes it, else the bench's value
        self.enable = None
        self.orbit = None
        self.iso_applied = 0      # isolation writes of the bench already in the tables
        self.clusters_of = None   # hook(model, phase0, front, settings) -> ClusterEvent, for table races
        self.errors = []

    def __deepcopy__(self, memo):
        """A copy of the model state for a trial event. The bench, the parsed lane words and the
        hook are shared: the first holds simulator handles and none of them is changed by an event."""
        other = copy.copy(self)
        memo[id(self)] = other
        for name, value in self.__dict__.items():
            if name not in ("bench", "lane_frames", "clusters_of"):
                setattr(other, name, copy.deepcopy(value, memo))
        return other

    def lock_options(self, q0_range, restarts=4, restart_delay=range(0, 82)):
        """Locks the model allows for a search that started at one of q0_range.

        A search without a majority starts again with q reset once its records
        are final. The specification leaves the clock open, so any restart
        from q = 324 to q = 405 of the failed search is allowed. Every search,
        the restarts included, reads SLOT at each header, the enables at
        q = 323 and ORBIT at q = 0. An enable write that completes at q = 322
        or 323 may count or not, so the locks of both readings are allowed.
        """
        slot, enable, orbit = self.search_registers()
        out = {}
        starts = {q0: q0 for q0 in q0_range}
        for _ in range(restarts + 1):
            failed = {}
            for q0, origin in starts.items():
                for lock in link.search_outcomes(self.lane_frames, q0, slot, enable, orbit):
                    if lock.locked:
                        key = (lock.first_event, lock.first_bcid)
                        lock.origins = out[key].origins + [origin] if key in out else [origin]
                        out[key] = lock
                    else:
                        for delay in restart_delay:
                            failed[q0 + link.RECORD_END + delay] = origin
            starts = failed
        return out

    def search_registers(self):
        """SLOT, the enables and ORBIT of the searches, the run's registers where given."""
        return tuple(getattr(self.bench, name) if live is None else live
                     for name, live in (("slot", self.slot), ("enable", self.enable), ("orbit", self.orbit)))

    def apply_iso_writes(self, phase0):
        """Put the isolation writes that every row of the event must see into the tables. A write
        that the event may or may not see is an error here: a test that races them installs
        clusters_of."""
        writes = self.bench.iso_writes
        must, may = table_write_bounds(writes, phase0)
        for write in writes[self.iso_applied:must]:
            self.backend.iso.set(write.kind, write.eta_bin, write.et_bin, write.value)
        self.iso_applied = max(self.iso_applied, must)
        if may > must and self.clusters_of is None:
            self.errors.append(f"isolation writes {must} to {may - 1} may land inside the event with phase 0 at "
                               f"{phase0}, which this check does not model")

    def event(self, phase0, bcid, event_num, settings, busy=0):
        start = phase0 + RELEASE_ROW0
        if any(done < start - 1 for done in self.hot_clears):
            self.hot.request_clear()
            self.hot_clears = [done for done in self.hot_clears if done >= start - 1]
        verdicts = link.event_verdicts(self.lane_frames, phase0, bcid, self.bench.slot, self.bench.enable)
        raw = link.event_towers(self.lane_frames, phase0, verdicts)
        front, cond = event_front(raw, verdicts, self.manual, self.hot.mask_for_event(), settings, bcid, event_num)
        masks_set, masks_released = self.hot.update(raw, verdicts, {k: getattr(settings, k) for k in (
            "hot_enable", "hot_threshold", "hot_rise", "hot_fall", "hot_mask_level", "hot_release_level")})
        self.apply_iso_writes(phase0)
        found = self.clusters_of(self, phase0, front, settings) if self.clusters_of else None
        listed = jet_list(calibrated_jets(front.candidates, settings, self.backend.lut))
        result = self.backend.decide(front, listed, settings, busy, found)
        return Expected(phase0, bcid, verdicts, front, result, settings, cond, masks_set, masks_released)


def event_front(raw, verdicts, manual, auto_mask, settings, bcid, event_num):
    """Front half of one event: RHO and G, conditioned towers (em bits included) and jet candidates."""
    return model_event_front(raw, verdicts, manual, auto_mask, settings, bcid, event_num)


async def write_at(tb, addr, value, target):
    """Start a write so that it completes close to clock target; return the clock it completed."""
    await tb.wait_cycle(target - 6)
    return await tb.write(addr, value)


async def wait_decisions(tb, count, budget=20000):
    """The count-th decision of the run, waiting at most budget clocks for it."""
    for _ in range(budget):
        if len(tb.decisions.seen) >= count:
            return tb.decisions.seen[count - 1]
        await RisingEdge(tb.dut.clk_i)
    raise AssertionError(f"fewer than {count} decisions within {budget} clocks")


async def commit_under_traffic(tb, rng, steps, change, wait_max):
    """Commit steps new settings sets while events run, starting once the first decision is out.

    Each set is the one in use changed by change(settings), followed by a wait of
    rng.integers(0, wait_max) clocks. Returns the commits list of commit_bank_options.
    """
    commits = [(0, tb.settings.copy())]
    while not tb.decisions.seen:
        await RisingEdge(tb.dut.clk_i)
    for _ in range(steps):
        new = tb.settings.copy()
        change(new)
        for addr, value in regs.settings_writes(new, tb.settings):
            await tb.write(addr, value)
        done = await tb.write(regs.COMMIT, 1)
        tb.settings = new.copy()
        commits.append((done, new.copy()))
        await ClockCycles(tb.dut.clk_i, int(rng.integers(0, wait_max)))
    return commits


def last_started(phase0, stop_done):
    """Phase-0 clocks that the last started event may have when a stop that completed at
    stop_done reaches the aligner in the next clock. An event starts at its period start,
    PERIOD_LEAD clocks before its phase 0, and a stop that arrives within a clock of a period
    start may or may not let that event start. phase0 is that of any event of the run."""
    arrive = stop_done + 1
    start = phase0 - PERIOD_LEAD
    last = start + EVENT_CLKS * ((arrive - start) // EVENT_CLKS)
    allowed = {last}
    if arrive - last <= 1:
        allowed.add(last - EVENT_CLKS)
    if last + EVENT_CLKS - arrive <= 1:
        allowed.add(last + EVENT_CLKS)
    return {clock + PERIOD_LEAD for clock in allowed}


def commit_bank_options(commits, phase0s, margin=2):
    """Settings sets each event may use, by the bank rule of the interface note.

    commits holds (clock of the COMMIT write's pready, settings) in order, the
    first entry being the set in use before the run. Commit i is copied in the
    clock after its pready, or 2 clocks after the decision of the last event
    released with set i - 2 when that is later, since such an event still names
    the target bank. An event whose release starts after a copy clock carries
    that set. The testbench stamps of pready can be a clock off, so an event
    whose release starts within margin clocks of a copy may carry either set,
    and the copy that waits for such an event has a range of clocks.
    Returns the options function and the (earliest, latest) copy clocks.
    """
    starts = [p + RELEASE_ROW0 for p in phase0s]
    copies = [None]

    def may_follow(e, i):
        """The copy of set i may come before the release of event e."""
        return i == 0 or starts[e] > copies[i][0] - margin

    def may_precede(e, i):
        """The copy of set i may come after the release of event e."""
        return i >= len(copies) or starts[e] <= copies[i][1] + margin

    def possible(e, i):
        return may_follow(e, i) and may_precede(e, i + 1)

    for i in range(1, len(commits)):
        low = high = commits[i][0] + 1
        for e, phase0 in enumerate(phase0s):
            if i >= 2 and possible(e, i - 2):
                high = max(high, phase0 + PHASE_DECISION + 2)
                if not may_follow(e, i - 1) and (i == 2 or not may_precede(e, i - 2)):
                    low = max(low, phase0 + PHASE_DECISION + 2)
        copies.append((low, high))

    def options(e):
        return [commits[i][1] for i in range(len(commits)) if possible(e, i)]
    return options, copies[1:]


def predict_drops(decision_cycles, handshake_cycles, write_delay=1, slots=2):
    """Which records the two-slot buffer drops, from the decision cycles and the
    observed last-word handshakes of the records that were kept."""
    kept_ends = deque(handshake_cycles)
    busy_until = []
    dropped = []
    for dec in decision_cycles:
        write = dec + write_delay
        busy_until = [h for h in busy_until if h is None or h >= write]
        if len(busy_until) >= slots:
            dropped.append(True)
            continue
        dropped.append(False)
        busy_until.append(kept_ends.popleft() if kept_ends else None)
    return dropped


def candidate_text(word):
    c = clusters.candidate_from_word(word)
    if c is None:
        return "empty" if word == 0 else f"invalid {word:#010x}"
    return f"(row {c.row}, phi {c.phi}, ET {c.et}, sat {c.sat}, iso {c.iso})"


def topo_text(word):
    counts = [(word >> (TRIJET_COUNT_LSB + TRIJET_COUNT_STRIDE * t)) & ((1 << TRIJET_COUNT_W) - 1) for t in range(4)]
    return (f"largest trijet code {word & 0xFFFFFF:#08x}, trijet counts {counts}, "
            f"MHT_PHI {(word >> MHT_PHI_LSB) & ((1 << MHT_PHI_W) - 1)}")


def compare_record(got, exp_words):
    diffs = []
    for index, (g, e) in enumerate(zip(got, exp_words)):
        if g == e:
            continue
        text = f"word {index} ({describe_word(index)}): {g:#018x}, expected {e:#018x} (xor {g ^ e:#x})"
        if index == 0 and (g ^ e) & 0xFFFFF:
            text += (f", found e/gamma {g >> 10 & 0x3FF} tau {g & 0x3FF}, expected e/gamma {e >> 10 & 0x3FF} "
                     f"tau {e & 0x3FF}")
        if index == TOPO_WORD:
            text += f"; found {topo_text(g)}, expected {topo_text(e)}"
        elif index >= EG_WORD0:
            for half in range(2):
                gw, ew = (g >> (32 * half)) & 0xFFFFFFFF, (e >> (32 * half)) & 0xFFFFFFFF
                if gw != ew:
                    entry = 2 * (index - (EG_WORD0 if index < TAU_WORD0 else TAU_WORD0)) + half
                    text += f"; entry {entry} {candidate_text(gw)}, expected {candidate_text(ew)}"
        diffs.append(text)
    if len(got) != len(exp_words):
        diffs.append(f"{len(got)} words, expected {len(exp_words)}")
    return diffs


# CHECKING
@dataclass
class RunResult:
    errors: list
    expected: list
    lock: object
    dropped: list


def split_segments(decisions):
    """Runs of decisions exactly one event apart."""
    segments = []
    for dec in decisions:
        if segments and dec.cycle - segments[-1][-1].cycle == EVENT_CLKS:
            segments[-1].append(dec)
        else:
            segments.append([dec])
    return segments


def check_run(bench, settings_options=None, event_num_first=0, busy_of=None, max_errors=30,
              q0_window=(-1, 4), search_starts=None, prepare_model=None, slot=None, enable=None, orbit=None,
              record_timing=False):
    """Compare every decision and record of a run with the model.

    Decisions split into segments, one per lock. search_starts gives for each
    segment the cycle near which its search started (default: the RUN writes
    and, after a segment, the end of its last release). settings_options(e)
    gives the settings sets that event e may use (default: the last committed
    set). slot, enable and orbit give the link.Register of each that the run
    writes, for the searches (default: the bench's value throughout).
    With record_timing, every record must leave its REC_WORDS words back to back, no
    sooner than RECORD_DELAY_MIN clocks after its decision (tready held high).
    """
    errors = model_geometry_errors() + list(bench.decisions.errors)
    model = TopModel(bench)
    model.slot, model.enable, model.orbit = slot, enable, orbit
    if prepare_model:
        prepare_model(model)
    decs = bench.decisions.seen
    if not decs:
        return RunResult(["no decision seen"], [], None, [])
    segments = split_segments(decs)
    if search_starts is None:
        search_starts = [c for c, v in bench.run_log if v][:1]
        for seg in segments[:-1]:
            search_starts.append(seg[-1].cycle - PHASE_DECISION + RELEASE_LAST)
    if len(search_starts) < len(segments):
        errors.append(f"{len(segments)} runs of decisions, {len(search_starts)} searches expected "
                      f"(runs start at cycles {[seg[0].cycle for seg in segments]})")
        return RunResult(errors, [], None, [])

    expected = []
    locks = []
    e = 0
    by_tag = {((words[0] >> 44) & 0xFFF, (words[0] >> 28) & 0xFFFF): words for _, words in bench.records if words}
    for seg, t_start in zip(segments, search_starts):
        options = model.lock_options(range(t_start + q0_window[0], t_start + q0_window[1]))
        phase0 = seg[0].cycle - PHASE_DECISION
        lock = options.get((phase0, seg[0].bcid))
        if lock is None:
            errors.append(f"decision at cycle {seg[0].cycle} (phase 0 at {phase0}) with crossing ID "
                          f"{seg[0].bcid} fits no lock the model allows for a search from about cycle "
                          f"{t_start}: {sorted(options)}")
            return RunResult(errors, expected, None, [])
        locks.append(lock)
        bench.log.info(f"lock at cycle {lock.first_event}, which a search started {min(lock.origins) - t_start} "
                       f"to {max(lock.origins) - t_start} clocks after the RUN write would give")
        for i, dec in enumerate(seg):
            p0 = phase0 + EVENT_CLKS * i
            bcid = (lock.first_bcid + 9 * i) % lock.orbit
            choices = settings_options(e) if settings_options else [bench.settings]
            busy = busy_of(p0 + PHASE_DECISION) if busy_of else 0
            try:
                exp = _event_any(model, p0, bcid, event_num_first + e, choices, busy, dec, by_tag)
            except link.Ambiguous as exc:
                errors.append(f"event {e}: stimulus outside the specified timing ({exc})")
                return RunResult(errors, expected, lock, [])
            expected.append(exp)
            r = exp.result
            if (dec.accept, dec.bcid, dec.items) != (int(r.accept), bcid, r.fired):
                errors.append(f"decision {e} (bcid {bcid}): accept {dec.accept} bcid {dec.bcid} items "
                              f"{dec.items:#x}, expected {int(r.accept)} {bcid} {r.fired:#x}")
            e += 1

    ends = [h for h, _ in bench.records]
    if ends != bench.last_word_cycles[:len(ends)]:
        errors.append(f"last-word handshakes seen at {bench.last_word_cycles}, the sink saw {ends}")
    # a run stopped by a RUN clear decides every event started before the clear, and no other
    for seg in segments:
        first_p0 = seg[0].cycle - PHASE_DECISION
        last_p0 = seg[-1].cycle - PHASE_DECISION
        clears = [c for c, v in bench.run_log if not v and c > first_p0]
        if not clears or any(first_p0 < r < clears[0] for r in bench.resync_log):
            continue
        allowed = last_started(first_p0, clears[0])
        if last_p0 not in allowed:
            errors.append(f"run from phase 0 at {first_p0} stopped by RUN clear at {clears[0]}: last event "
                          f"decided has phase 0 at {last_p0}, expected {sorted(allowed)}")

    dropped = predict_drops([d.cycle for d in decs], ends)
    bench.log.debug(f"decisions {[d.cycle for d in decs]}, record ends {ends}, dropped {dropped}")
    kept = [exp for exp, drop in zip(expected, dropped) if not drop]
    carry = False
    drop_bits = []
    for drop in dropped:
        if drop:
            carry = True
        else:
            drop_bits.append(carry)
            carry = False
    if record_timing:
        kept_decisions = [d.cycle for d, drop in zip(decs, dropped) if not drop]
        for index, (first, (last, _), dec_cycle) in enumerate(zip(bench.record_starts, bench.records,
                                                                  kept_decisions)):
            if last - first != REC_WORDS - 1 or first - dec_cycle < RECORD_DELAY_MIN:
                errors.append(f"record {index}: words at clocks {first} to {last} after the decision at "
                              f"{dec_cycle}, expected {REC_WORDS} back to back from {dec_cycle + RECORD_DELAY_MIN} "
                              f"on")
    if len(bench.records) != len(kept):
        errors.append(f"{len(bench.records)} records, expected {len(kept)} "
                      f"({sum(dropped)} dropped of {len(dropped)})")
    for index, ((_, got), exp, drop_bit) in enumerate(zip(bench.records, kept, drop_bits)):
        diffs = compare_record(got, exp.result.record(drop=drop_bit))
        if diffs:
            errors.append(f"record {index} (bcid {exp.bcid}, event {exp.front.event_num}, verdicts "
                          f"{_verdict_text(exp.verdicts)}): " + "; ".join(diffs[:6]))
        if len(errors) > max_errors:
            break
    errors = model.errors + errors
    result = RunResult(errors, expected, locks[0], dropped)
    result.model = model
    result.locks = locks
    result.segments = segments
    return result


def model_geometry_errors():
    """The testbench and the reference model must agree on the geometry and timebase, or every
    comparison below would mean nothing."""
    pairs = [("rows", frames.N_ROWS, N_ROWS), ("frame words", frames.FRAME_WORDS, FRAME_WORDS)]
    pairs += [(name, getattr(link, name, None), value) for name, value in (
        ("SKEW_MAX", SKEW_MAX), ("JITTER_MAX", JITTER_MAX), ("ON_TIME_EARLY", ON_TIME_EARLY),
        ("ON_TIME_LATE", ON_TIME_LATE), ("PERIOD_LEAD", PERIOD_LEAD), ("PHASE_TRAILER", PHASE_TRAILER),
        ("PHASE_RELEASE", PHASE_RELEASE), ("PHASE_DECISION", PHASE_DECISION),
        ("LATENCY_AT_LOCK", LATENCY_AT_LOCK), ("LATENCY_L_MIN", LATENCY_L_MIN), ("LATENCY_L_MAX", LATENCY_L_MAX))]
    return [f"reference model has {name} {got}, the testbench {want}" for name, got, want in pairs if got != want]


def _event_any(model, p0, bcid, event_num, choices, busy, dec, records=None):
    """Model the event under each allowed settings set and keep the one that the decision and,
    where it was kept, the record match (the drop bit aside)."""
    if len(choices) == 1:
        return model.event(p0, bcid, event_num, choices[0], busy)
    got = (records or {}).get((bcid, event_num & 0xFFFF))
    trials = []
    for settings in choices:
        trial = copy.deepcopy(model)
        exp = trial.event(p0, bcid, event_num, settings, busy)
        score = int((dec.accept, dec.items) == (int(exp.result.accept), exp.result.fired))
        if got is not None:
            want = exp.result.record()
            score += 2 * int([w & ~(1 << 27) if i == 0 else w for i, w in enumerate(got)] == want)
        trials.append((score, len(trials), trial, exp))
    # the last set that fits best, or the first when none fits
    _, _, trial, exp = max(trials, key=lambda t: (t[0], t[1] if t[0] else -t[1]))
    model.__dict__.update(trial.__dict__)
    return exp


def _verdict_text(verdicts):
    bad = {lane: towers.VERDICT_NAMES[v] for lane, v in enumerate(verdicts) if v}
    return str(bad) if bad else "all good"


def nominal_latency(decisions, nominal_headers, bounds=(LATENCY_L_MIN, LATENCY_L_MAX)):
    """L of every decision, taken from the nominal trailer of the event its crossing ID names.

    nominal_headers maps the crossing ID of every event sent to its nominal header clock. Only
    decision clocks and crossing IDs are used, so the figures do not rest on PHASE_DECISION.
    Returns the latencies in decision order and the errors: a crossing ID that no event was
    sent with, an L outside bounds (LATENCY_L_MIN to LATENCY_L_MAX unless given), or an L that
    changes in the run.
    """
    latencies = []
    errors = []
    for dec in decisions:
        header = nominal_headers.get(dec.bcid)
        if header is None:
            errors.append(f"decision at clock {dec.cycle} with crossing ID {dec.bcid}, which no event was sent with")
            continue
        latencies.append(dec.cycle - (header + NOMINAL_TRAILER))
    found = sorted(set(latencies))
    low, high = bounds
    outside = [value for value in found if not low <= value <= high]
    if outside:
        errors.append(f"decision {outside} clocks after the nominal trailer, expected {low} to {high}")
    if len(found) > 1:
        errors.append(f"decision {found} clocks after the nominal trailer, expected one value for the run")
    return latencies, errors


def assert_clean(dut, result, what=""):
    for text in result.errors[:30]:
        dut._log.error(text)
    assert not result.errors, f"{len(result.errors)} mismatches {what}"


def counter_addresses():
    addrs = [regs.lane_err(lane, kind) for lane in range(N_LANES) for kind in range(5)]
    addrs += [regs.PARITY_ERRORS, regs.SATURATED_TOWERS, regs.MASKS_SET, regs.MASKS_RELEASED,
              regs.EVENTS_DECIDED, regs.EVENTS_ACCEPTED, regs.RECORDS_DROPPED]
    addrs += [regs.veto(cause) for cause in range(4)]
    addrs += [regs.item_fired(item) for item in range(32)] + [regs.item_accepted(item) for item in range(32)]
    return addrs


async def check_counter_clear(bench):
    """COUNTER_CLEAR with no event in flight leaves every counter at zero."""
    await bench.write(regs.COUNTER_CLEAR, 1)
    errors = []
    for addr in counter_addresses():
        got = await bench.read(addr)
        if got:
            errors.append(f"counter {addr:#06x} reads {got} after COUNTER_CLEAR")
    return errors


async def check_counters(bench, result):
    """Read every counter over APB and compare it with the totals of the modelled events."""
    expected = {}
    kinds = [towers.LENGTH, towers.HEADER, towers.CRC, towers.OVERFLOW, towers.LATE]
    for lane in range(N_LANES):
        for index, verdict in enumerate(kinds):
            expected[regs.lane_err(lane, index)] = sum(exp.verdicts[lane] == verdict for exp in result.expected)
    expected[regs.PARITY_ERRORS] = sum(exp.cond.parity_errors for exp in result.expected)
    expected[regs.SATURATED_TOWERS] = sum(exp.cond.saturated for exp in result.expected)
    expected[regs.MASKS_SET] = sum(exp.masks_set for exp in result.expected)
    expected[regs.MASKS_RELEASED] = sum(exp.masks_released for exp in result.expected)
    expected[regs.EVENTS_DECIDED] = len(result.expected)
    expected[regs.EVENTS_ACCEPTED] = sum(int(exp.result.accept) for exp in result.expected)
    expected[regs.RECORDS_DROPPED] = sum(result.dropped)
    for cause in range(4):
        expected[regs.veto(cause)] = sum(bool(exp.result.veto >> cause & 1) for exp in result.expected
                                         if exp.result.fired and not exp.result.accept)
    for item in range(32):
        expected[regs.item_fired(item)] = sum(exp.result.fired >> item & 1 for exp in result.expected)
        expected[regs.item_accepted(item)] = sum(exp.result.eligible >> item & 1 for exp in result.expected
                                                 if exp.result.accept)
    assert sorted(expected) == sorted(counter_addresses())
    errors = []
    for addr, want in sorted(expected.items()):
        got = await bench.read(addr)
        if got != want:
            errors.append(f"counter {addr:#06x} reads {got}, model {want}")
    return errors
