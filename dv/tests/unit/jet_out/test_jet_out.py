import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_fields, pack_jet_list, pack_tag,
                    pack_sums, pack_masses, pack_trijets, pack_cond_event, DECISION_SPEC, Jet, EMPTY, Failures,
                    long_run, ROW_LAST, DETA_MAX, N_TOWERS, N_ROWS)
from vymodel.sums import Sums
from vymodel.mass import Masses
from vymodel.record import record_words, describe_word, REC_WORDS, REC_FORMAT, RHO_WORD, RHO_LSB, RHO_GOOD_LSB
from vymodel.trijet import Trijets
from vymodel import clusters
from vymodel.clusters import Candidate
from vytb import svpack

PKG = svpack.package()
EVENT_CLKS = 81
# phases of one event, as on the top level
PHASE_COND = PKG.params["PHASE_COND_ROW0"] + N_ROWS  # conditioner event result, the clock after its last row
# The candidate lists of the next event arrive 53 clocks after this event's decision, while
# its 60 words are still being written.
PHASE_CLUS_LIST = PKG.params["PHASE_CLUS_LIST"]
PHASE_LIST = PKG.params["PHASE_LIST"]
PHASE_MASS = PKG.params["PHASE_MASS"]
PHASE_DECISION = PKG.params["PHASE_DECISION"]
LAT_TRIJET_MAX = 2  # largest trijet code after the window counts
PHASE_RHO = PKG.params["PHASE_RHO"]
RHO_T = PKG["rho_t"]
RHO_MAX = 15 << 12
N_GOOD = 36
WRITE_DELAY = 1  # record written in the clock after the decision
FIRST_WORD = 3  # word 0 at this many clocks after the decision at the earliest
CLUS_ET_FULL = PKG.params["CLUS_ET_FULL"]
FOUND_MAX = (1 << PKG.params["CLUS_FOUND_W"]) - 1
N_LIST = PKG.params["N_CLUS"]
KINDS = ("eg", "tau")
CANDIDATE_PORTS = [f"{kind}_{what}_i" for kind in KINDS for what in ("valid", "list", "found")]
TRIJET_PORTS = ["trijets_valid_i", "trijets_i", "trijet_max_valid_i", "trijet_max_i"]
N_TRIPLETS = PKG.params["N_TRIPLETS"]
N_TRIJET_WINDOWS = PKG.params["N_TRIJET_WINDOWS"]
# record word of the trijets and MHT direction, as the specification lays it out
TOPO_WORD = 59
TOPO_COUNT_LSB = 24
TOPO_COUNT_STRIDE = 8
TOPO_PHI_LSB = 56


def random_candidate_list(r, count=None):
    """A list as the sorter gives it, with the found count of the event behind it."""
    count = r.choice([0, 1, 2, 5, 11, 12, 12, 12]) if count is None else count
    cands = []
    for _ in range(count):
        sat = r.random() < 0.1
        et = CLUS_ET_FULL if sat else r.choice([r.randint(1, 2046), r.randint(1, 9207), r.randint(1, CLUS_ET_FULL)])
        cands.append(Candidate(r.randint(0, ROW_LAST), r.randint(0, 71), et, int(sat), r.randint(0, 1)))
    entries = clusters.candidate_list(cands)
    found = count if count < N_LIST else r.choice([12, 13, r.randint(12, FOUND_MAX), FOUND_MAX, FOUND_MAX])
    return entries, found


def random_event(r, number):
    bcid = r.getrandbits(12)
    count = r.randint(0, 12)
    jets = sorted((Jet(1, r.randint(0, 1), r.randint(0, ROW_LAST), r.randint(0, 71), r.getrandbits(16))
                   for _ in range(count)), key=Jet.key) + [EMPTY] * (12 - count)
    mht_x = r.randint(-(1 << 20), (1 << 20) - 1)
    mht_y = r.randint(-(1 << 20), (1 << 20) - 1)
    sums = Sums(r.getrandbits(20), mht_x, mht_y, r.getrandbits(41), r.getrandbits(4), r.getrandbits(4),
                r.randint(0, 71), [r.randint(0, 36) for _ in range(12)])
    masses = Masses([r.randint(0, DETA_MAX) for _ in range(66)], [r.getrandbits(24) for _ in range(66)],
                    r.getrandbits(24), [r.randint(0, 66) for _ in range(8)])
    eg, eg_found = random_candidate_list(r)
    tau, tau_found = random_candidate_list(r)
    trijets = Trijets()
    trijets.codes = [r.choice([0, (1 << 24) - 1, r.getrandbits(24)]) for _ in range(N_TRIPLETS)]
    trijets.win_count = [r.choice([0, r.randint(0, N_TRIPLETS), N_TRIPLETS]) for _ in range(N_TRIJET_WINDOWS)]
    trijets.max_code = r.choice([max(trijets.codes), 0, (1 << 24) - 1, r.getrandbits(24)])
    return dict(bcid=bcid, event_num=number & 0xFFFF, bank=r.randint(0, 1), jets=jets, sums=sums,
                masses=masses, trijets=trijets, flags=r.getrandbits(9), lanes=r.getrandbits(36),
                accept=r.randint(0, 1), fired=r.getrandbits(32), eligible=r.getrandbits(32),
                veto=r.getrandbits(4), zs=r.choice([r.randint(0, N_TOWERS), N_TOWERS]), eg=eg, eg_found=eg_found, tau=tau,
                tau_found=tau_found, clus_phase={kind: PHASE_CLUS_LIST for kind in KINDS}, rho=0, good=0)


def words_of(ev, drop):
    return record_words(ev["bcid"], ev["event_num"], drop, ev["accept"], ev["flags"], ev["lanes"], ev["jets"],
                        ev["sums"], ev["masses"], ev["fired"], ev["eligible"], ev["veto"], ev["eg"], ev["tau"],
                        ev["eg_found"], ev["tau_found"], ev["trijets"], ev["rho"], ev["good"])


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
        self.rho_idle = 0
        dut.rho_i.value = 0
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

    async def candidates(self, ev, kind, phase0):
        """One candidate list pulse at its phase."""
        dut = self.dut
        await skip(dut, phase0 + ev["clus_phase"][kind] - cycle_now())
        getattr(dut, f"{kind}_valid_i").value = 1
        getattr(dut, f"{kind}_list_i").value = clusters.list_value(ev[kind])
        getattr(dut, f"{kind}_found_i").value = ev[f"{kind}_found"]
        await RisingEdge(dut.clk_i)
        getattr(dut, f"{kind}_valid_i").value = 0

    async def event(self, ev):
        """Drive one event's inputs at its phases from its RHO pulse at phase 82; returns after its decision."""
        dut = self.dut
        tag = pack_tag(ev["bcid"], ev["event_num"], ev["bank"])
        phase0 = cycle_now() - PHASE_RHO
        lists = [cocotb.start_soon(self.candidates(ev, kind, phase0)) for kind in KINDS]
        dut.rho_i.value = RHO_T.pack({"valid": 1, "tag": tag, "rho": ev["rho"], "good": ev["good"]})
        ev["rho_cycle"] = cycle_now() + 1
        await RisingEdge(dut.clk_i)
        dut.rho_i.value = self.rho_idle
        await skip(dut, PHASE_COND - PHASE_RHO - 1)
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
        dut.trijets_valid_i.value = 1
        dut.trijets_i.value = pack_trijets(ev["trijets"].codes, ev["trijets"].win_count)
        await RisingEdge(dut.clk_i)
        dut.sums_valid_i.value = 0
        dut.masses_valid_i.value = 0
        dut.trijets_valid_i.value = 0
        await skip(dut, LAT_TRIJET_MAX - 1)
        dut.trijet_max_valid_i.value = 1
        dut.trijet_max_i.value = ev["trijets"].max_code
        await RisingEdge(dut.clk_i)
        dut.trijet_max_valid_i.value = 0
        await skip(dut, PHASE_DECISION - PHASE_MASS - LAT_TRIJET_MAX - 1)
        decision = dict(valid=1, tag=tag, accept=ev["accept"], fired=ev["fired"], eligible=ev["eligible"],
                        veto=ev["veto"])
        dut.decision_i.value = pack_fields(DECISION_SPEC, decision)
        self.events.append((cycle_now(), ev))
        await RisingEdge(dut.clk_i)
        decision["valid"] = 0
        dut.decision_i.value = pack_fields(DECISION_SPEC, decision)
        for task in lists:
            await task

    async def run(self, count, number=0, shape=None):
        """Events 81 clocks apart, overlapping as on the top level; shape may change each event."""
        tasks = []
        for k in range(count):
            ev = random_event(self.r, number + k)
            if shape:
                shape(ev)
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
    for name in ["list_valid_i", "list_tag_i", "list_i", "sums_valid_i", "sums_i", "masses_valid_i",
                 "masses_i", "cond_event_i", "decision_i", "m_tready_i"] + CANDIDATE_PORTS + TRIJET_PORTS:
        getattr(dut, name).value = 0
    await start(dut)
    return Bench(dut, ready_pattern)


@cocotb.test()
async def ready_held_high(dut):
    """With tready high every record leaves whole, 60 words on 60 clocks, none dropped."""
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
    """tready released so that word 59 is taken around the clock of the next write."""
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


# ELECTRON, PHOTON AND TAU CANDIDATES
def extreme_lists(ev, k):
    """Found counts at 0, 12, 1,023 and between; lists empty, partly filled and full of extreme entries."""
    shapes = ["empty", "full_max", "one", "full_mixed", "eleven"]
    for n, kind in enumerate(KINDS):
        shape = shapes[(k + 2 * n) % len(shapes)]
        if shape == "empty":
            ev[kind], ev[f"{kind}_found"] = [None] * N_LIST, 0
        elif shape == "full_max":
            ev[kind] = [Candidate(ROW_LAST, 71, CLUS_ET_FULL, 1, 1)] * N_LIST
            ev[f"{kind}_found"] = FOUND_MAX
        elif shape == "one":
            ev[kind] = [Candidate(0, 0, 1, 0, 0)] + [None] * (N_LIST - 1)
            ev[f"{kind}_found"] = 1
        elif shape == "full_mixed":
            cands = [Candidate(row, (7 * row) % 72, 16000 - row, row % 2, (row // 2) % 2) for row in range(0, N_ROWS, 5)]
            ev[kind] = clusters.candidate_list(cands)
            ev[f"{kind}_found"] = FOUND_MAX - 1 if k % 2 else 12
        else:
            ev[kind] = clusters.candidate_list([Candidate(r, 70, 300 + r, 0, 1) for r in range(11)])
            ev[f"{kind}_found"] = 11


@cocotb.test()
async def candidate_words_and_found_counts(dut):
    """Records of 60 words with candidate words 47 to 58 and found counts in word 0, 1,023 included."""
    bench = await setup(dut, lambda c: True)
    counter = {"k": 0}

    def shape(ev):
        extreme_lists(ev, counter["k"])
        counter["k"] += 1

    await bench.run(20, shape=shape)
    await skip(dut, 200)
    records, drops = bench.check()
    bench.fail.check(drops == 0 and len(records) == 20, f"{len(records)} records, {drops} drops")
    # the found fields and the last word read directly, besides the word-by-word comparison
    for rec, (_, ev) in zip(records, bench.events):
        word0 = rec[0][1]
        got = ((word0 >> 10) & 0x3FF, word0 & 0x3FF)
        bench.fail.check(got == (ev["eg_found"], ev["tau_found"]),
                         f"event {ev['event_num']}: found counts {got} in word 0, driven "
                         f"{(ev['eg_found'], ev['tau_found'])}")
        bench.fail.check(rec[-1][2] == 1 and all(h[2] == 0 for h in rec[:-1]),
                         f"event {ev['event_num']}: tlast not on word {REC_WORDS - 1} alone")
    seen = {ev[f"{kind}_found"] for _, ev in bench.events for kind in KINDS}
    bench.fail.check({0, 1, 11, 12, FOUND_MAX} <= seen, f"test: found counts {sorted(seen)}")
    bench.fail.done()


@cocotb.test()
async def candidate_lists_at_any_phase(dut):
    """Candidate lists pulse at their own clocks between phase PHASE_CLUS_LIST and the jet list, while the
    record before is still being written, with random backpressure."""
    r = rng()
    bench = await setup(dut, lambda c: r.random() < 0.8)

    def shape(ev):
        for kind in KINDS:
            ev["clus_phase"][kind] = r.randint(PHASE_CLUS_LIST, PHASE_LIST)

    await bench.run(200 if long_run() else 60, shape=shape)
    await skip(dut, 400)
    bench.check()
    bench.fail.done()


@cocotb.test()
async def one_event_every_81_clocks(dut):
    """With tready high every slot is free again before the record two events later needs it: no drop,
    and each slot is held for the same number of clocks."""
    bench = await setup(dut, lambda c: True)
    await bench.run(100 if long_run() else 40)
    await skip(dut, 300)
    records, drops = bench.check()
    holds = sorted({rec[-1][0] + 1 - (decision + WRITE_DELAY) for rec, (decision, _) in zip(records, bench.events)})
    dut._log.info(f"slot held {holds} clocks from its write clock to the clock after word {REC_WORDS - 1}")
    bench.fail.check(drops == 0 and len(records) == len(bench.events), f"{drops} drops with tready high")
    bench.fail.check(len(holds) == 1 and REC_WORDS < holds[0] < 2 * EVENT_CLKS,
                     f"slot hold {holds}, expected one value above {REC_WORDS} and below {2 * EVENT_CLKS}")
    bench.fail.done()


@cocotb.test()
async def slot_hold_as_documented(dut):
    """With tready high a slot is held 122 clocks (interface, section Jet record stream) and word 0 is
    presented no earlier than 63 clocks after the decision."""
    bench = await setup(dut, lambda c: True)
    await bench.run(12)
    await skip(dut, 300)
    records, drops = bench.check()
    holds = sorted({rec[-1][0] - decision for rec, (decision, _) in zip(records, bench.events)})
    starts = sorted({rec[0][0] - decision for rec, (decision, _) in zip(records, bench.events)})
    bench.fail.check(holds == [122], f"slot held {holds} clocks (decision to the handshake of word 59), "
                                     "the interface gives 122")
    bench.fail.check(min(starts) >= 63, f"word 0 presented {starts} clocks after the decision, at the earliest 63")
    bench.fail.done()


# RECORD FORMAT
@cocotb.test()
async def format_number_and_wide_deta(dut):
    """Word 0 carries the format number in bits 23:20, and every pair word carries the driven dEta in
    bits 30:24 of each half, dEta values above 63 and up to the largest included."""
    bench = await setup(dut, lambda c: True)
    r = rng("format")
    counter = {"k": 0}

    def shape(ev):
        k = counter["k"]
        counter["k"] += 1
        if k % 3 == 0:
            ev["masses"].deta = [64 + (p + k) % (DETA_MAX - 63) for p in range(66)]
        elif k % 3 == 1:
            ev["masses"].deta = [DETA_MAX if p % 2 else 63 for p in range(66)]
        ev["masses"].code = [r.choice([0, (1 << 24) - 1, r.getrandbits(24)]) for _ in range(66)]

    await bench.run(12, shape=shape)
    await skip(dut, 200)
    records, drops = bench.check()
    bench.fail.check(drops == 0 and len(records) == 12, f"{len(records)} records, {drops} drops")
    widest = 0
    for rec, (_, ev) in zip(records, bench.events):
        word0 = rec[0][1]
        bench.fail.check((word0 >> 20) & 0xF == REC_FORMAT,
                         f"event {ev['event_num']}: format number {(word0 >> 20) & 0xF}, expected {REC_FORMAT}")
        for p in range(66):
            half = (rec[14 + p // 2][1] >> (32 * (p % 2))) & 0xFFFFFFFF
            got = ((half >> 24) & 0x7F, half & 0xFFFFFF, half >> 31)
            want = (ev["masses"].deta[p], ev["masses"].code[p], 0)
            widest = max(widest, got[0])
            bench.fail.check(got == want, f"event {ev['event_num']} pair {p}: dEta, code, bit 31 {got}, driven {want}")
    bench.fail.check(widest == DETA_MAX, f"test: largest dEta read {widest}")
    bench.fail.done()


# TRIJETS AND MHT DIRECTION
def topo_fields(word):
    """Word 59 split as the specification lays it out, with the bits it leaves zero."""
    counts = [(word >> (TOPO_COUNT_LSB + TOPO_COUNT_STRIDE * t)) & 0x1F for t in range(N_TRIJET_WINDOWS)]
    used = 0xFFFFFF | (0x7F << TOPO_PHI_LSB)
    for t in range(N_TRIJET_WINDOWS):
        used |= 0x1F << (TOPO_COUNT_LSB + TOPO_COUNT_STRIDE * t)
    return word & 0xFFFFFF, counts, (word >> TOPO_PHI_LSB) & 0x7F, word & ~used


@cocotb.test()
async def topo_word_and_format(dut):
    """Records of 60 words with format 4 in word 0, and word 59 read field by field: the largest trijet code in
    23:0, window t's count in 8t+28:8t+24, MHT_PHI in 62:56 and every other bit zero, with codes 0, 1 and all
    ones, counts 0 and 20 and MHT_PHI 0, 36 and 71."""
    bench = await setup(dut, lambda c: True)
    r = rng("topo")
    counter = {"k": 0}
    codes = [0, 1, (1 << 24) - 1, 1 << 23, (62 << 18) | ((1 << 18) - 1)]
    count_sets = [[0] * 4, [N_TRIPLETS] * 4, [1, 2, 3, 4], [N_TRIPLETS, 0, 19, 1]]
    phis = [0, 71, 36, 1, 70]

    def shape(ev):
        k = counter["k"]
        counter["k"] += 1
        ev["trijets"].max_code = codes[k % len(codes)] if k < 15 else r.getrandbits(24)
        ev["trijets"].win_count = list(count_sets[k % len(count_sets)]) if k < 15 else \
            [r.randint(0, N_TRIPLETS) for _ in range(N_TRIJET_WINDOWS)]
        ev["sums"].mht_phi = phis[k % len(phis)] if k < 15 else r.randint(0, 71)

    await bench.run(24, shape=shape)
    await skip(dut, 200)
    records, drops = bench.check()
    bench.fail.check(REC_WORDS == 60 and drops == 0 and len(records) == 24, f"{len(records)} records of "
                                                                           f"{REC_WORDS} words, {drops} drops")
    for rec, (_, ev) in zip(records, bench.events):
        if len(rec) != REC_WORDS:
            continue
        bench.fail.check((rec[0][1] >> 20) & 0xF == REC_FORMAT, f"event {ev['event_num']}: format "
                                                                 f"{(rec[0][1] >> 20) & 0xF}")
        got = topo_fields(rec[TOPO_WORD][1])
        want = (ev["trijets"].max_code, ev["trijets"].win_count, ev["sums"].mht_phi, 0)
        bench.fail.check(got == want, f"event {ev['event_num']}: word 59 code, counts, MHT_PHI, other bits {got}, "
                                      f"driven {want}")
        bench.fail.check(rec[TOPO_WORD][2] == 1, f"event {ev['event_num']}: tlast not on word 59")
    bench.fail.done()


@cocotb.test()
async def drop_with_two_records_buffered(dut):
    """tready low while two records fill both slots: the next two are dropped whole with one dropped_o pulse
    each, the first record kept after the release carries the drop bit, and the one after it does not."""
    release = {"at": 1 << 40}
    bench = await setup(dut, lambda c: c >= release["at"])
    first = cycle_now()
    # events k decide about first + 81 k + PHASE_DECISION - 81, so the buffer frees before event 4 decides
    release["at"] = first + 3 * EVENT_CLKS + PHASE_DECISION - EVENT_CLKS + 5
    await bench.run(6)
    await skip(dut, 400)
    records, drops = bench.check()
    kept = [rec[0][1] for rec in records if rec]
    numbers = [(w >> 28) & 0xFFFF for w in kept]
    drop_bits = [(w >> 27) & 1 for w in kept]
    bench.fail.check(numbers == [0, 1, 4, 5], f"records of events {numbers}, expected 0, 1, 4 and 5")
    bench.fail.check(drop_bits == [0, 0, 1, 0], f"drop bits {drop_bits}, expected on the record of event 4 only")
    bench.fail.check(len(bench.drop_pulses) == 2, f"{len(bench.drop_pulses)} dropped_o pulses, expected 2")
    bench.fail.done()


# EVENT-LEVEL PILE-UP DENSITY
def rho_fields(word):
    """RHO, G and the bits word 9 leaves zero besides MHT_Y."""
    used = ((1 << 21) - 1) | (0xFFFF << RHO_LSB) | (0x3F << RHO_GOOD_LSB)
    return (word >> RHO_LSB) & 0xFFFF, (word >> RHO_GOOD_LSB) & 0x3F, word & ~used


def rho_shape(r):
    counter = {"k": 0}
    values = [(0, 0), (RHO_MAX, N_GOOD), (1, 1), (0xFFFF, 63), (0, N_GOOD), (0x1234, 17)]

    def shape(ev):
        k = counter["k"]
        counter["k"] += 1
        ev["rho"], ev["good"] = values[k] if k < len(values) else (r.randint(0, RHO_MAX), r.randint(0, N_GOOD))

    return shape


def check_rho_words(bench, records):
    """Word 9 of every record read field by field against its own event, and format 4 in word 0."""
    kept = [ev for _, ev in bench.events]
    numbers = {ev["event_num"]: ev for ev in kept}
    for rec in records:
        if len(rec) != REC_WORDS:
            continue
        ev = numbers.get((rec[0][1] >> 28) & 0xFFFF)
        if not bench.fail.check(ev is not None, f"record of unknown event {(rec[0][1] >> 28) & 0xFFFF}"):
            continue
        bench.fail.check((rec[0][1] >> 20) & 0xF == 4, f"event {ev['event_num']}: format {(rec[0][1] >> 20) & 0xF}")
        got = rho_fields(rec[RHO_WORD][1])
        want = (ev["rho"], ev["good"], 0)
        bench.fail.check(got == want, f"event {ev['event_num']}: word 9 RHO, G, other bits {got}, driven {want}")


@cocotb.test()
async def rho_of_each_event(dut):
    """Word 9 carries RHO and G of the record's own event, G 0 and 36 among them, while the next event's
    RHO pulse arrives before the record is built, with junk on rho_i between the pulses."""
    r = rng("rho")
    bench = await setup(dut, lambda c: True)
    bench.rho_idle = RHO_T.pack({"valid": 0, "tag": pack_tag(4095, 0xFFFF, 1), "rho": 0xFFFF, "good": 63})
    await bench.run(16, shape=rho_shape(r))
    await skip(dut, 200)
    records, drops = bench.check()
    bench.fail.check(drops == 0 and len(records) == 16, f"{len(records)} records, {drops} drops")
    check_rho_words(bench, records)
    events = [ev for _, ev in bench.events]
    for (decision, ev), after in zip(bench.events, events[1:]):
        bench.fail.check(after["rho_cycle"] < decision + WRITE_DELAY,
                         f"test: RHO of event {after['event_num']} at {after['rho_cycle']}, not before the record "
                         f"of event {ev['event_num']} (decision {decision})")
    bench.fail.check({0, N_GOOD} <= {ev["good"] for ev in events}, "test: G 0 and 36 not both sent")
    bench.fail.done()


@cocotb.test()
async def rho_with_drops(dut):
    """Random backpressure and long stalls with RHO and G on every event: a dropped event's RHO never reaches
    another record, and the drop rule is that of version 1.3."""
    r = rng("rho drops")
    stall = {"until": 0}

    def pattern(cycle):
        return cycle >= stall["until"] and r.random() < 0.55

    bench = await setup(dut, pattern)
    bench.rho_idle = RHO_T.pack({"valid": 0, "tag": 0, "rho": 0x0F0F, "good": 5})
    stall["until"] = cycle_now() + 5 * EVENT_CLKS + 200

    def shape(ev):
        ev["rho"], ev["good"] = r.randint(0, RHO_MAX), r.randint(0, N_GOOD)

    await bench.run(200 if long_run() else 60, shape=shape)
    stall["until"] = 0
    bench.ready_pattern = lambda c: True
    await skip(dut, 400)
    records, drops = bench.check()
    check_rho_words(bench, records)
    bench.fail.check(drops > 0, "test: no record dropped")
    bench.fail.done()
