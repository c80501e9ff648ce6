import copy

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from vymodel import link, regs
from vytb.clock import cycle
from vytb.top import FRAME_WORDS

FRAME_SPAN = FRAME_WORDS - 1     # header to trailer of a clean frame


class ModelBench:
    """The bench as the model reads it, with the enables and SLOT of the event being modelled."""

    def __init__(self, tb):
        self._tb = tb
        self.slot = tb.slot
        self.enable = tb.enable

    def __getattr__(self, name):
        return getattr(self._tb, name)


def events_take(enable, slot):
    """Model hook: every event takes the enables and SLOT in force at its phase 74."""
    def one(register, name, phase0):
        values = register.for_event(phase0)
        if len(values) != 1:
            raise AssertionError(f"{name} written within phases {regs.LIVE_TAKE_SURE} to "
                                 f"{regs.LIVE_TAKE_LATE - 1} of the event at {phase0}: the test must keep out "
                                 f"of that window")
        return values.pop()

    def prepare(model):
        model.bench = ModelBench(model.bench)
        plain = model.event

        def event(phase0, *args, **kwargs):
            model.bench.enable = one(enable, "LANE_ENABLE", phase0)
            model.bench.slot = one(slot, "SLOT", phase0)
            return plain(phase0, *args, **kwargs)
        model.event = event
    return prepare


# OTHER READINGS
def _enabled_at_header(lane_frames, enable):
    return [[frame for frame in frames if enable.at(frame.header_clock) >> lane & 1]
            for lane, frames in enumerate(lane_frames)]


def other_readings(lane_frames, q0, slot, enable, orbit):
    """Locks of a search from q0 if the design took the enables or SLOT at another point
    than the specification. A test of the rule needs these to differ from its lock."""
    close = q0 + link.RECORD_END
    return {
        "enables at q = 0": link.predict_lock(lane_frames, q0, slot, enable.at(q0), orbit),
        "enables at the first event": link.predict_lock(lane_frames, q0, slot, enable.at(q0 + link.START_MIN),
                                                        orbit),
        "records of lanes enabled at the header": link.predict_lock(_enabled_at_header(lane_frames, enable), q0,
                                                                    slot, enable, orbit),
        "SLOT at q = 0": link.predict_lock(lane_frames, q0, slot.at(q0), enable, orbit),
        "SLOT at the frame end": link.predict_lock(lane_frames, q0, lambda clock: slot.at(clock + FRAME_SPAN),
                                                   enable, orbit),
        "SLOT at q = 324": link.predict_lock(lane_frames, q0, slot.at(close), enable, orbit),
    }


def outcome(lock):
    return (lock.locked, lock.first_event, lock.first_bcid) if lock.locked else (False,)


def check_rule_decides(lane_frames, q0_range, slot, enable, orbit, readings):
    """The lock by the rule differs from the lock of every reading named, for every q0."""
    for q0 in q0_range:
        rule = outcome(link.predict_lock(lane_frames, q0, slot, enable, orbit))
        others = other_readings(lane_frames, q0, slot, enable, orbit)
        for name in readings:
            assert outcome(others[name]) != rule, (f"search from {q0}: {name} gives the lock of the rule "
                                                   f"{rule}, so the test cannot tell them apart")


# EXACT WRITE CLOCKS
class ApbLog:
    """Completion clock of every APB transfer at the top's ports, the clock in which pready is
    high and so the first clock in which a live register holds the value written."""

    def __init__(self, dut):
        self.dut = dut
        self.transfers = []       # (completion clock, write, address)
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            select = dut.apb_psel.value
            if not select.is_resolvable or not int(select) or not int(dut.apb_penable.value):
                continue
            ready = dut.apb_pready.value
            if ready.is_resolvable and int(ready):
                self.transfers.append((cycle(), int(dut.apb_pwrite.value), int(dut.apb_paddr.value)))

    def last_write(self, addr):
        done, write, was_addr = self.transfers[-1]
        assert (write, was_addr) == (1, addr), f"APB log out of step: {self.transfers[-1]}"
        return done


class ExactWriter:
    """Writes that complete at the top's ports in a chosen clock."""

    def __init__(self, tb):
        self.tb = tb
        self.log = ApbLog(tb.dut)
        self.lead = None

    async def measure(self, addr, value):
        """Clocks from a write request at a rising edge to its completion, from three writes of
        a value the register already holds."""
        leads = set()
        for _ in range(3):
            start = cycle() + 4
            await self.tb.wait_cycle(start)
            stamp = await self.tb.write(addr, value)
            leads.add(self.log.last_write(addr) - start)
            self.stamp = stamp - self.log.last_write(addr)
        assert len(leads) == 1, f"write completion varies by {sorted(leads)} clocks"
        self.lead = leads.pop()
        self.tb.log.info(f"a write completes {self.lead} clocks after its request, the testbench stamps it "
                         f"{self.stamp} clocks after the clock of pready")
        return self.lead

    async def write(self, addr, value, target):
        """Write so that pready completes the transfer in clock target; return that clock."""
        assert cycle() < target - self.lead, f"clock {target} already too close to write {addr:#06x}"
        await self.tb.wait_cycle(target - self.lead)
        await self.tb.write(addr, value)
        done = self.log.last_write(addr)
        assert done == target, f"write of {addr:#06x} completed at clock {done}, planned {target}"
        return done


# EVENTS THAT MAY TAKE EITHER VALUE
def events_take_either(enable, slot, chosen):
    """Model hook: every event takes the enables and SLOT in force at its phase 74, and where a
    write completed at phase 73 or 74 the model runs the event with each value and keeps the one
    that its record and decision show. chosen maps phase 0 to the (enable, slot) kept."""
    def prepare(model):
        model.bench = ModelBench(model.bench)
        plain = model.event
        records = {((w[0] >> 44) & 0xFFF, (w[0] >> 28) & 0xFFFF): w for _, w in model.bench.records if w}
        decisions = {d.cycle: d for d in model.bench.decisions.seen}

        def fits(exp, event_num):
            dec = decisions.get(exp.phase0 + link.PHASE_DECISION)
            if dec is not None and (dec.accept, dec.items) != (int(exp.result.accept), exp.result.fired):
                return False
            got = records.get((exp.bcid, event_num & 0xFFFF))
            want = exp.result.record()
            return got is None or [w & ~(1 << 27) if i == 0 else w for i, w in enumerate(got)] == want

        def event(phase0, bcid, event_num, *args, **kwargs):
            options = [(e, s) for e in sorted(enable.for_event(phase0)) for s in sorted(slot.for_event(phase0))]
            saved = (copy.deepcopy(model.hot), copy.deepcopy(model.backend))
            exp = None
            for pick in options:
                model.hot, model.backend = copy.deepcopy(saved[0]), copy.deepcopy(saved[1])
                model.bench.enable, model.bench.slot = pick
                exp = plain(phase0, bcid, event_num, *args, **kwargs)
                if fits(exp, event_num):
                    chosen[phase0] = pick
                    return exp
            chosen[phase0] = None
            return exp
        model.event = event
    return prepare


# SEARCH START
def start_offsets(result, anchors):
    """For each run of decisions, the offsets from its anchor clock of the search starts that
    the model says give the lock seen."""
    return [None if anchor is None else sorted({origin - anchor for origin in lock.origins})
            for lock, anchor in zip(result.locks, anchors)]


def common_offsets(offsets):
    """Offsets that fit every search, since a search starts at one fixed delay."""
    common = set(offsets[0]) if offsets else set()
    for values in offsets[1:]:
        common &= set(values)
    return sorted(common)
