import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_fields, pack_jet_list, pack_tag,
                    pack_sums, pack_masses, pack_cond_event, DECISION_SPEC, Jet, EMPTY, Failures,
                    long_run)
from vymodel.sums import Sums
from vymodel.mass import Masses
from vymodel.record import record_words, describe_word, REC_WORDS

EVENT_CLKS = 81
# phases of one event, as on the top level
PHASE_COND = 132
PHASE_LIST = 158
PHASE_MASS = 169
PHASE_DECISION = 175
WRITE_DELAY = 1  # record written in the clock after the decision
FIRST_WORD = 3  # word 0 at this many clocks after the decision at the earliest


def random_event(r, number):
    bcid = r.getrandbits(12)
    count = r.randint(0, 12)
    jets = sorted((Jet(1, r.randint(0, 1), r.randint(0, 55), r.randint(0, 71), r.getrandbits(16))
                   for _ in range(count)), key=Jet.key) + [EMPTY] * (12 - count)
    mht_x = r.randint(-(1 << 20), (1 << 20) - 1)
    mht_y = r.randint(-(1 << 20), (1 << 20) - 1)
    sums = Sums(r.getrandbits(20), mht_x, mht_y, r.getrandbits(41), r.getrandbits(4), r.getrandbits(4))
    masses = Masses([r.randint(0, 55) for _ in range(66)], [r.getrandbits(24) for _ in range(66)],
                    r.getrandbits(24), [r.randint(0, 66) for _ in range(8)])
    return dict(bcid=bcid, event_num=number & 0xFFFF, bank=r.randint(0, 1), jets=jets, sums=sums,
                masses=masses, flags=r.getrandbits(9), lanes=r.getrandbits(36),
                accept=r.randint(0, 1), fired=r.getrandbits(32), eligible=r.getrandbits(32),
                veto=r.getrandbits(4), zs=r.randint(0, 4032))


def words_of(ev, drop):
    return record_words(ev["bcid"], ev["event_num"], drop, ev["accept"], ev["flags"], ev["lanes"], ev["jets"],
                        ev["sums"], ev["masses"], ev["fired"], ev["eligible"], ev["veto"])


class Bench:
    def __init__(self, dut, ready_pattern, fail=None):
        self.dut = dut
        self.fail = fail or Failures(dut._log)
        self.r = rng("driver")
        self.ready_pattern = ready_pattern
        self.events = []  # (decision cycle, event)
        self.handshakes = []  # (cycle, data, last)
        self.drop_pulses = []
        self.stall_errors = 0
        self.tasks = [cocotb.start_soon(self.drive_ready()), cocotb.start_soon(self.monitor())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def drive_ready(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            dut.m_tready_i.value = int(self.ready_pattern(cycle_now()))

    async def monitor(self):
        dut = self.dut
        held = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycle = cycle_now()
            if resolved(dut.dropped_o):
                self.drop_pulses.append(cycle)
            valid = resolved(dut.m_tvalid_o)
            if held is not None:
                # AXI4-Stream: valid and payload hold until the handshake
                ok = valid and (resolved(dut.m_tdata_o), resolved(dut.m_tlast_o)) == held
                self.fail.check(ok, f"cycle {cycle}: stream changed before the handshake")
            if not valid:
                held = None
                continue
            data, last = resolved(dut.m_tdata_o), resolved(dut.m_tlast_o)
            if resolved(dut.m_tready_i):
                self.handshakes.append((cycle, data, last))
                held = None
            else:
                held = (data, last)

    async def event(self, ev):
        """Drive one event's inputs at its phases; returns after its decision."""
        dut = self.dut
        tag = pack_tag(ev["bcid"], ev["event_num"], ev["bank"])
        await skip(dut, PHASE_COND - EVENT_CLKS)
        dut.cond_event_i.value = pack_cond_event(tag, ev["flags"], ev["lanes"], ev["zs"])
        await RisingEdge(dut.clk_i)
        dut.cond_event_i.value = pack_cond_event(tag, ev["flags"], ev["lanes"], ev["zs"], valid=0)
        await skip(dut, PHASE_LIST - PHASE_COND - 1)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(ev["jets"])
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        await skip(dut, PHASE_MASS - PHASE_LIST - 1)
        dut.sums_valid_i.value = 1
        dut.sums_i.value = pack_sums(ev["sums"])
        dut.masses_valid_i.value = 1
        dut.masses_i.value = pack_masses(ev["masses"])
        await RisingEdge(dut.clk_i)
        dut.sums_valid_i.value = 0
        dut.masses_valid_i.value = 0
        await skip(dut, PHASE_DECISION - PHASE_MASS - 1)
        decision = dict(valid=1, tag=tag, accept=ev["accept"], fired=ev["fired"], eligible=ev["eligible"],
                        veto=ev["veto"])
        dut.decision_i.value = pack_fields(DECISION_SPEC, decision)
        self.events.append((cycle_now(), ev))
        await RisingEdge(dut.clk_i)
        decision["valid"] = 0
        dut.decision_i.value = pack_fields(DECISION_SPEC, decision)

    async def run(self, count, number=0):
        """Events 81 clocks apart, overlapping as on the top level."""
        tasks = []
        for k in range(count):
            ev = random_event(self.r, number + k)
            tasks.append(cocotb.start_soon(self.event(ev)))
            await skip(self.dut, EVENT_CLKS)
        for t in tasks:
            await t

    def check(self):
        """Replay the buffer rule on the observed handshakes and compare every record."""
        records = []
        for k in range(0, len(self.handshakes), REC_WORDS):
            records.append(self.handshakes[k:k + REC_WORDS])
        expected = []
        done = []  # last-word handshake cycle of every record written
        drop_pending = False
        drops = 0
        for decision_cycle, ev in self.events:
            write = decision_cycle + WRITE_DELAY
            busy = sum(1 for h in done if h is None or h >= write)
            self.dut._log.debug(f"event {ev['event_num']}: decision {decision_cycle}, write {write}, "
                                f"slots busy {busy}, last words at {done}")
            if busy >= 2:
                drops += 1
                drop_pending = True
                continue
            index = len(done)
            rec = records[index] if index < len(records) else None
            last = rec[-1][0] if rec and len(rec) == REC_WORDS else None
            done.append(last)
            expected.append((decision_cycle, words_of(ev, drop_pending), ev["event_num"]))
            drop_pending = False
        self.fail.check(len(records) == len(expected),
                        f"{len(records)} records seen, {len(expected)} expected ({drops} drops)")
        for (decision, words, number), rec in zip(expected, records):
            if not self.fail.check(len(rec) == REC_WORDS, f"event {number}: record of {len(rec)} words"):
                continue
            self.fail.check(rec[0][0] >= decision + FIRST_WORD,
                            f"event {number}: word 0 at cycle {rec[0][0]}, decision at {decision}")
            for w, (cycle, data, last) in enumerate(rec):
                self.fail.check(data == words[w], f"event {number} word {w} ({describe_word(w)}): "
                                                  f"{data:016x}, model {words[w]:016x}")
                self.fail.check(last == int(w == REC_WORDS - 1), f"event {number} word {w}: tlast {last}")
        self.fail.check(len(self.drop_pulses) == drops, f"{len(self.drop_pulses)} dropped_o pulses, {drops} drops")
        self.dut._log.info(f"{len(self.events)} events, {len(records)} records, {drops} drops")
        return records, drops


async def setup(dut, ready_pattern):
    for name in ("list_valid_i", "list_tag_i", "list_i", "sums_valid_i", "sums_i", "masses_valid_i",
                 "masses_i", "cond_event_i", "decision_i", "m_tready_i"):
        getattr(dut, name).value = 0
    await start(dut)
    return Bench(dut, ready_pattern)


@cocotb.test()
async def ready_held_high(dut):
    """With tready high every record leaves whole, 47 words on 47 clocks, none dropped."""
    bench = await setup(dut, lambda c: True)
    await bench.run(40)
    await skip(dut, 200)
    records, drops = bench.check()
    starts = {rec[0][0] - decision for rec, (decision, _) in zip(records, bench.events)}
    dut._log.info(f"word 0 leaves {sorted(starts)} clocks after the decision with tready high")
    for rec in records:
        bench.fail.check(rec[-1][0] - rec[0][0] == REC_WORDS - 1, "record not on consecutive clocks")
    bench.fail.check(drops == 0, "drop with tready held high")
    bench.fail.done()


@cocotb.test()
async def random_backpressure(dut):
    """Random tready at several duty cycles: content, order, drop rule and drop bit."""
    r = rng()
    duty = {"c": 0.5}

    def pattern(cycle):
        if cycle % 4000 == 0:
            duty["c"] = r.choice([0.1, 0.3, 0.5, 0.57, 0.6, 0.9])
        return r.random() < duty["c"]

    bench = await setup(dut, pattern)
    await bench.run(800 if long_run() else 250)
    duty["c"] = 1.0
    await skip(dut, 300)
    _, drops = bench.check()
    bench.fail.check(drops > 0, "random backpressure never dropped a record")
    bench.fail.done()


@cocotb.test()
async def long_stall_drops(dut):
    """tready low for several events: two records kept, the rest dropped, drop bit in the next."""
    stall = {"until": 0}
    bench = await setup(dut, lambda c: c >= stall["until"])
    stall["until"] = cycle_now() + 6 * EVENT_CLKS + 300
    await bench.run(12)
    await skip(dut, 300)
    records, drops = bench.check()
    bench.fail.check(drops >= 3, f"only {drops} drops in a long stall")
    bench.fail.done()


@cocotb.test()
async def slot_frees_at_handshake_edge(dut):
    """tready released so that word 46 is taken around the clock of the next write."""
    release = {"at": 0}
    bench = await setup(dut, lambda c: c >= release["at"])
    for offset in range(-3, 4):
        if offset > -3:
            bench.stop()
            await reset(dut)
            bench = Bench(dut, lambda c: c >= release["at"], bench.fail)
        first = cycle_now()
        # two records fill the buffer, the third is written at its decision + 2
        release["at"] = first + 2 * EVENT_CLKS + PHASE_DECISION + WRITE_DELAY - REC_WORDS + 1 + offset
        await bench.run(5)
        await skip(dut, 300)
        records, drops = bench.check()
        dut._log.info(f"release offset {offset}: {drops} drops")
    bench.fail.done()


@cocotb.test()
async def reset_mid_record(dut):
    """Reset while a record is leaving: nothing stale afterwards and no drop bit carried."""
    stall = {"until": 0}
    bench = await setup(dut, lambda c: c >= stall["until"] and c % 3 != 0)
    stall["until"] = cycle_now() + 3 * EVENT_CLKS + 200
    await bench.run(4)
    await skip(dut, 20)
    bench.stop()
    await reset(dut, 2)
    bench = Bench(dut, lambda c: True, bench.fail)
    await bench.run(4, number=100)
    await skip(dut, 200)
    records, drops = bench.check()
    bench.fail.check(drops == 0 and len(records) == 4, "records after reset")
    bench.fail.done()
