import os
import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import vytb  # noqa: F401  (puts the model on the path)
from vymodel import clusters
from vymodel.clusters import Candidate
from vytb import svpack
from vytb.clock import start_clock, watchdog
from backtb import N_ROWS, ROW_LAST, row_ctl
from vytb.rowstream import EVENT_CLKS, tag

PKG = svpack.package()
N_SLOTS = PKG.params["N_CLUS_SLOTS"]
N_LIST = PKG.params["N_CLUS"]
LAT_LIST = PKG.params["LAT_CLUS_SORT_ROW"] + PKG.params["LAT_SORT_MERGE"]  # last row in to the list pulse
ET_FULL = clusters.ET_FULL
FOUND_MAX = clusters.FOUND_MAX
ROW_CTL = PKG["row_ctl_t"]
TAG = PKG["event_tag_t"]
SLOT = PKG["clus_slot_t"]
ENTRY = PKG["clus_t"]
LONG = vytb.long_run()


def seed_rng(stream=""):
    return random.Random(f"{os.environ.get('SEED', '1')}:cand_sort:{stream}")


# STIMULUS
def candidate(r, row, slot, et=None, sat=None, iso=None):
    sat = (r.random() < 0.04) if sat is None else sat
    if et is None:
        pick = r.random()
        et = r.randint(1, 300) if pick < 0.5 else r.randint(0, 9207) if pick < 0.9 else r.randint(0, ET_FULL)
    return Candidate(row, 2 * slot + r.randint(0, 1), ET_FULL if sat else et, int(sat),
                     r.randint(0, 1) if iso is None else iso)


def empty_event():
    return [[None] * N_SLOTS for _ in range(N_ROWS)]


def random_event(r, fill=None, ties=None):
    rows = empty_event()
    for row in range(N_ROWS):
        rate = fill if fill is not None else r.choice([0, 0, 0.02, 0.05, 0.2, 1.0])
        for s in range(N_SLOTS):
            if r.random() < rate:
                et = r.choice(ties) if ties and r.random() < 0.6 else None
                rows[row][s] = candidate(r, row, s, et=et)
    return rows


def event_with(count, r, et=None):
    """Exactly count candidates spread over the event."""
    rows = empty_event()
    spots = r.sample([(row, s) for row in range(N_ROWS) for s in range(N_SLOTS)], count)
    for row, s in spots:
        rows[row][s] = candidate(r, row, s, et=et(r) if et else None)
    return rows


def short_rows(r, counts, first_row, et=None):
    """One row of slots for each count, the candidates at random slots of rows first_row on."""
    rows = []
    for k, count in enumerate(counts):
        row = first_row + k
        slots = [None] * N_SLOTS
        for s in r.sample(range(N_SLOTS), count):
            slots[s] = candidate(r, row, s, et=et(r) if et else None)
        rows.append(slots)
    return rows


def slots_value(r, slots, stale):
    value = clusters.slot_row_value(slots)
    if stale:
        for s, c in enumerate(slots):
            if c is None and r.random() < 0.5:
                junk = SLOT.pack({"valid": 0, "sat": r.randint(0, 1), "iso": r.randint(0, 1),
                                  "phi": r.randint(0, 127), "et": r.randint(0, ET_FULL)})
                value |= junk << (SLOT.width * s)
    return value


# BENCH
class SortBench:
    def __init__(self, dut):
        self.dut = dut
        self.r = seed_rng("driver")
        start_clock(dut.clk_i)
        self.cycle = 0
        self.schedule = {}       # cycle -> (ctl value, slots value)
        self.expected = {}       # cycle -> (tag, list value, found, label)
        self.held = None         # (tag, list, found) of the last pulse
        self.errors = 0
        self.lists = 0
        self.in_reset = False
        self.reset_clocks = 0    # checks since the reset was asserted
        self.zero_checks = 0     # clocks checked at zero before a first pulse
        self.reset_low = set()   # cycles in which rst_ni read low
        self.running = True
        self.next_start = None
        self.event_num = 0
        self.found_seen = set()
        self.idle_junk = False

    def error(self, text):
        self.errors += 1
        if self.errors <= 20:
            self.dut._log.error(text)

    def add_event(self, rows, start=None, stale=False, label="event", bank=None):
        start = self.add_rows(rows, start=start, stale=stale, label=label, bank=bank)
        self.next_start = start + EVENT_CLKS
        return start

    def add_rows(self, rows, first_row=0, start=None, stale=False, label="event", bank=None):
        """Rows from first_row on, the first flag on the first of them and the last flag on the last.
        The next event may follow in the clock after the last row."""
        r = self.r
        if start is None:
            start = self.next_start if self.next_start is not None else self.cycle + 4
        event_tag = tag(r.randint(0, 4095), self.event_num & 0xFFFF, r.randint(0, 1) if bank is None else bank)
        for k, slots in enumerate(rows):
            row = first_row + k
            assert all(c is None or (c.row == row and c.phi // 2 == s) for s, c in enumerate(slots))
            assert start + k not in self.schedule
            ctl = dict(row_ctl(row, event_tag), first=int(k == 0), last=int(k == len(rows) - 1))
            self.schedule[start + k] = (ROW_CTL.pack(ctl), slots_value(r, slots, stale))
        found = [c for slots in rows for c in slots if c is not None]
        ref = clusters.candidate_list(found)
        self.expected[start + len(rows) - 1 + LAT_LIST] = (event_tag, clusters.list_value(ref),
                                                          min(len(found), FOUND_MAX), f"{label} ({len(found)} found)")
        self.event_num += 1
        self.next_start = start + len(rows)
        return start

    async def run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            entry = self.schedule.pop(self.cycle, None)
            if entry is None:
                if self.idle_junk:
                    dut.row_ctl_i.value = ROW_CTL.pack({"valid": 0, "first": 1, "last": 1,
                                                        "row": self.r.randint(0, 63),
                                                        "tag": TAG.unpack(self.r.getrandbits(TAG.width))})
                    dut.slots_i.value = self.r.getrandbits(SLOT.width * N_SLOTS)
                else:
                    dut.row_ctl_i.value = 0
                    dut.slots_i.value = 0
            else:
                dut.row_ctl_i.value, dut.slots_i.value = entry
            await ReadOnly()
            self.check()

    def value(self, handle):
        value = handle.value
        if not value.is_resolvable:
            self.error(f"cycle {self.cycle}: {handle._name} not known ({value})")
            return None
        return int(value)

    def check(self):
        dut = self.dut
        if not dut.rst_ni.value:
            self.reset_low.add(self.cycle)
        pulse = self.value(dut.list_valid_o)
        if self.in_reset:
            if pulse:
                self.error(f"cycle {self.cycle}: list_valid_o during reset")
            self.held = None
            # The clock in which the reset falls is left out, because the test sets
            # the reset in that clock and the order against the driver is not fixed.
            self.reset_clocks += 1
            if self.reset_clocks > 1:
                self.check_zero("during reset")
            return
        want = self.expected.pop(self.cycle, None)
        if not pulse:
            if want is not None:
                self.error(f"cycle {self.cycle}: no list_valid_o {LAT_LIST} clocks after the last row of {want[3]}")
            elif self.held is None:
                self.check_zero("before the first list pulse after reset")
            else:
                got = (self.value(dut.list_tag_o), self.value(dut.list_o), self.value(dut.found_o))
                if got != self.held:
                    self.error(f"cycle {self.cycle}: list, tag or found changed between pulses")
                    self.held = got
            return
        got = (self.value(dut.list_tag_o), self.value(dut.list_o), self.value(dut.found_o))
        if want is None:
            self.error(f"cycle {self.cycle}: list_valid_o without an event {LAT_LIST} clocks before")
            return
        self.held = got
        event_tag, ref, found, label = want
        self.lists += 1
        self.found_seen.add(found)
        if got[0] != TAG.pack(event_tag):
            self.error(f"cycle {self.cycle} {label}: tag {TAG.unpack(got[0] or 0)}, sent {event_tag}")
        if got[2] != found:
            self.error(f"cycle {self.cycle} {label}: found {got[2]}, model {found}")
        if got[1] != ref:
            have = [ENTRY.unpack(((got[1] or 0) >> (ENTRY.width * k)) & ((1 << ENTRY.width) - 1))
                    for k in range(N_LIST)]
            model = [ENTRY.unpack((ref >> (ENTRY.width * k)) & ((1 << ENTRY.width) - 1)) for k in range(N_LIST)]
            for k in range(N_LIST):
                if have[k] != model[k]:
                    self.error(f"cycle {self.cycle} {label} entry {k}: {have[k]}, model {model[k]}")

    def check_zero(self, when):
        dut = self.dut
        self.zero_checks += 1
        for handle in (dut.list_valid_o, dut.list_tag_o, dut.list_o, dut.found_o):
            value = self.value(handle)
            if value:
                self.error(f"cycle {self.cycle}: {handle._name} reads {value:#x} {when}")

    async def reset(self, cycles=4, keep_rows=False):
        """With keep_rows the rows already scheduled are still driven, during the
        reset and after it, as from a source that is not reset."""
        dut = self.dut
        dut._log.info(f"reset near cycle {self.cycle} for {cycles} clocks")
        dut.rst_ni.value = 0
        self.in_reset = True
        self.reset_clocks = 0
        if not keep_rows:
            self.schedule.clear()
            self.next_start = None
        self.expected.clear()
        await Timer(1, unit="ns")
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1
        self.in_reset = False

    async def drain(self):
        last = max(self.expected, default=self.cycle)
        while self.cycle <= last + 2:
            await RisingEdge(self.dut.clk_i)

    async def finish(self):
        await self.drain()
        self.running = False
        for cycle in sorted(self.expected):
            self.error(f"cycle {cycle}: list of {self.expected[cycle][3]} not seen")
        self.dut._log.info(f"{self.lists} lists checked, found counts {sorted(self.found_seen)[:8]} .. "
                           f"{sorted(self.found_seen)[-4:]}")
        assert self.errors == 0, f"{self.errors} mismatches"


async def start_bench(dut, budget=400000):
    sb = SortBench(dut)
    dut.row_ctl_i.value = 0
    dut.slots_i.value = 0
    cocotb.start_soon(watchdog(dut.clk_i, budget, "candidate sorter test"))
    cocotb.start_soon(sb.run())
    await sb.reset()
    return sb


# TESTS
@cocotb.test()
async def test_directed(dut):
    """Empty event, one candidate, ties across and within rows, 13 and 36 in a row, the top rows, saturated, ET 0,
    found limits."""
    sb = await start_bench(dut)
    r = seed_rng("directed")
    sb.add_event(empty_event(), label="empty")
    one = empty_event()
    one[ROW_LAST][35] = Candidate(ROW_LAST, 71, 3, 0, 1)
    sb.add_event(one, label=f"one at row {ROW_LAST} phi 71")
    first = empty_event()
    first[0][0] = Candidate(0, 0, 9, 0, 0)
    sb.add_event(first, label="one at row 0 phi 0")
    ties = empty_event()
    for row in (0, 5, 10, 30, 55, 56, 60, ROW_LAST):
        for s, phi in ((0, 0), (1, 3), (18, 36), (35, 71)):
            ties[row][s] = Candidate(row, phi, 100, 0, row % 2)
    ties[20][5] = Candidate(20, 10, 101, 0, 0)
    sb.add_event(ties, label="ties across and within rows")
    sat = empty_event()
    sat[3][2] = Candidate(3, 4, ET_FULL, 1, 1)
    sat[3][10] = Candidate(3, 20, ET_FULL, 0, 0)
    sat[40][2] = Candidate(40, 5, ET_FULL, 1, 0)
    sat[41][0] = Candidate(41, 1, ET_FULL - 1, 0, 1)
    sb.add_event(sat, label="saturated")
    thirteen = empty_event()
    for k in range(13):
        row, s = 4 * k, (11 * k) % N_SLOTS
        thirteen[row][s] = Candidate(row, 2 * s + k % 2, 500 - k, 0, k % 2)
    sb.add_event(thirteen, label="13 candidates")
    upper = empty_event()
    for k, row in enumerate(range(ROW_LAST - 7, N_ROWS)):
        for s in (k, k + 18):
            upper[row][s] = Candidate(row, 2 * s + 1, 2000 + 16 * row + s % 7, 0, row % 2)
    sb.add_event(upper, label=f"16 candidates in rows {ROW_LAST - 7} to {ROW_LAST}")
    full = empty_event()
    full[17] = [Candidate(17, 2 * s + (s % 2), 1000 + (s % 3), 0, s % 2) for s in range(N_SLOTS)]
    sb.add_event(full, label="36 in one row")
    full_ties = empty_event()
    full_ties[0] = [Candidate(0, 2 * s + 1, 7, 0, 0) for s in range(N_SLOTS)]
    full_ties[ROW_LAST] = [Candidate(ROW_LAST, 2 * s, 7, 0, 1) for s in range(N_SLOTS)]
    full_ties[ROW_LAST][35] = Candidate(ROW_LAST, 70, ET_FULL, 1, 1)
    sb.add_event(full_ties, label=f"36 equal in rows 0 and {ROW_LAST}")
    zero = empty_event()
    zero[2][0] = Candidate(2, 0, 0, 0, 0)
    zero[2][15] = Candidate(2, 30, 0, 0, 1)
    zero[9][6] = Candidate(9, 12, 0, 0, 0)
    zero[50][30] = Candidate(50, 60, 1, 0, 0)
    sb.add_event(zero, label="ET 0")
    for count in (1022, 1023, 1024, 1500):
        sb.add_event(event_with(count, r), label=f"{count} candidates")
    every = [[Candidate(row, 2 * s + (row + s) % 2, (row * 37 + s * 11) % 64, 0, s % 2) for s in range(N_SLOTS)]
             for row in range(N_ROWS)]
    sb.add_event(every, label="every slot valid")
    sb.add_event(empty_event(), label="empty after full")
    await sb.finish()
    assert {0, 1022, 1023}.issubset(sb.found_seen)


@cocotb.test()
async def test_random(dut):
    """Random rows from empty to full, ties from a small pool, events 81 clocks apart or more."""
    sb = await start_bench(dut, budget=2000000)
    r = seed_rng("random")
    count = 1500 if LONG else 120
    for k in range(count):
        ties = [r.randint(0, 400) for _ in range(3)] + [ET_FULL, 0] if k % 3 == 0 else None
        start = None
        if sb.next_start is not None and r.random() < 0.2:
            start = sb.next_start + r.randint(1, 30)
        fill = r.choice([None, None, 0.002, 0.005, 0.02, 0.3])
        sb.add_event(random_event(r, fill=fill, ties=ties), start=start, label=f"random {k}")
        if k % 20 == 19:
            await sb.drain()
    await sb.finish()


@cocotb.test()
async def test_stale_empty_slots(dut):
    """Empty slots and idle rows carry stale fields, which the valid bit must hide."""
    sb = await start_bench(dut)
    r = seed_rng("stale")
    sb.idle_junk = True
    for k in range(30 if LONG else 8):
        sb.add_event(random_event(r, fill=r.choice([0.0, 0.01, 0.1, 0.5])), stale=True, label=f"stale {k}")
    await sb.finish()


@cocotb.test()
async def test_reset_mid_event(dut):
    """An event cut by a reset gives no list, and the events after it sort as usual."""
    sb = await start_bench(dut)
    r = seed_rng("reset")
    for cut in (1, 30, 55, ROW_LAST, ROW_LAST + LAT_LIST - 1):
        start = sb.add_event(random_event(r, fill=0.3), label="cut by a reset")
        while sb.cycle < start + cut:
            await RisingEdge(dut.clk_i)
        await sb.reset(cycles=2)
        for k in range(3):
            sb.add_event(random_event(r), label=f"after a reset at row {cut}")
        await sb.drain()
    await sb.finish()


@cocotb.test()
async def test_outputs_zero_from_reset(dut):
    """Every output reads zero from a reset until the first pulse, after the first reset and after resets in traffic."""
    sb = await start_bench(dut)
    r = seed_rng("zero")
    sb.idle_junk = True
    idle = r.randint(100, 200)
    await ClockCycles(dut.clk_i, idle)
    assert sb.zero_checks >= idle - 2, f"{sb.zero_checks} clocks checked at zero after the first reset"
    sb.add_event(random_event(r, fill=0.05), label="first after the first reset")
    await sb.drain()
    assert sb.lists == 1

    # Offsets from row 0 of the event that the reset falls in, up to after its pulse
    points = [0, 1, 28, 55, ROW_LAST, ROW_LAST + 1, ROW_LAST + LAT_LIST - 1, ROW_LAST + LAT_LIST,
              ROW_LAST + LAT_LIST + 1, 70]
    if LONG:
        points += [r.randint(0, EVENT_CLKS - 1) for _ in range(40)]
    for point in points:
        sb.add_event(random_event(r, fill=0.05), label="before the reset")
        start = sb.add_event(random_event(r, fill=r.choice([0.01, 0.05, 0.3])), label="in the reset")
        while sb.cycle < start + point:
            await RisingEdge(dut.clk_i)
        lists = sb.lists
        await sb.reset(cycles=r.randint(2, 4))
        checks = sb.zero_checks
        idle = r.randint(0, 120)
        await ClockCycles(dut.clk_i, idle)
        assert sb.zero_checks >= checks + idle - 1, f"reset at offset {point}: clocks not checked at zero"
        assert sb.held is None, f"reset at offset {point}: a pulse came before any event was sent"
        sb.add_event(random_event(r, fill=0.05), label=f"first after a reset at offset {point}")
        sb.add_event(random_event(r), label=f"second after a reset at offset {point}")
        await sb.drain()
        assert sb.lists == lists + 2
    await sb.finish()


@cocotb.test()
async def test_reset_rows_after_cut(dut):
    """Rows that remain of an event cut by a reset, the last row among them, give no list and leave the outputs at zero."""
    sb = await start_bench(dut)
    r = seed_rng("cut rows")
    # The reset is held over at least two clocks, as the reset synchronizer gives it.
    cases = [(1, 2), (2, 3), (17, 2), (40, 4), (50, 4), (51, 3), (52, 2), (58, 3), (60, 2)]  # (row of the reset, clocks held)
    if LONG:
        cases += [(cut, r.randint(2, 4)) for cut in r.sample(range(1, ROW_LAST - 5), 25)]
    for cut, hold in cases:
        assert cut + hold < N_ROWS - 1
        sb.add_event(random_event(r, fill=0.3), label="before the cut")
        await sb.drain()
        rows = random_event(r, fill=r.choice([None, 0.02, 0.1, 1.0]))
        if not any(rows[N_ROWS - 1]):
            s = r.randrange(N_SLOTS)
            rows[N_ROWS - 1][s] = candidate(r, N_ROWS - 1, s)
        start = sb.add_event(rows, label=f"cut at row {cut}")
        while sb.cycle < start + cut:
            await RisingEdge(dut.clk_i)
        await sb.reset(cycles=hold, keep_rows=True)
        checks = sb.zero_checks
        lists = sb.lists
        sb.add_event(random_event(r, fill=r.choice([None, 0.05])), start=sb.next_start + r.randint(0, 20),
                     label=f"first after the cut at row {cut}")
        sb.add_event(random_event(r), label=f"second after the cut at row {cut}")
        await sb.drain()
        assert sb.lists == lists + 2

        # Rows driven after the reset read high, up to the last row
        low = [row for row in range(N_ROWS) if start + row in sb.reset_low]
        left = [row for row in range(N_ROWS) if low and row > max(low)]
        assert low and left and left[-1] == N_ROWS - 1, f"cut at row {cut}: rows {low} in the reset"
        remaining = sum(c is not None for row in left for c in rows[row])
        assert remaining > 0, f"cut at row {cut}: no candidate in rows {left[0]} to {ROW_LAST}"
        dut._log.info(f"cut at row {cut}: rows {low[0]} to {low[-1]} in the reset, "
                      f"{remaining} candidates in rows {left[0]} to {ROW_LAST}")
        assert sb.zero_checks >= checks + N_ROWS - 1 + LAT_LIST - cut - hold, \
            f"cut at row {cut}: clocks not checked at zero ({remaining} candidates in {len(left)} rows left)"
    await sb.finish()


@cocotb.test()
async def test_short_events(dut):
    """Events of one and two rows, with none, some, 12 and more than 12 candidates, back to back and after gaps,
    between full events."""
    sb = await start_bench(dut)
    r = seed_rng("short")
    cases = [[0]] + [[n] for n in range(1, N_LIST)]
    cases += [[0, 0]] + [[a, n - a] for n in range(1, N_LIST) for a in sorted({0, n // 2, n})]
    cases += [[N_LIST, 0], [0, N_LIST], [6, 6], [N_LIST, 1], [1, N_LIST], [6, 7], [N_LIST, N_LIST], [20, 3],
              [N_SLOTS, N_SLOTS], [N_LIST + 1, 0], [0, N_LIST + 1]]
    for _ in range(3 if LONG else 1):
        for gap_mode in ("back to back", "gaps", "mixed"):
            order = cases[:]
            r.shuffle(order)
            sb.idle_junk = gap_mode != "back to back"
            start = sb.add_event(random_event(r), label=f"full before {gap_mode}")
            sb.next_start = start + N_ROWS
            for counts in order:
                first_row = r.choice([0, ROW_LAST - len(counts) + 1, r.randint(0, N_ROWS - len(counts))])
                ties = (lambda q: q.choice([0, 40, 41, ET_FULL])) if r.random() < 0.3 else None
                rows = short_rows(r, counts, first_row, et=ties)
                gap = 0
                if gap_mode == "gaps" or (gap_mode == "mixed" and r.random() < 0.5):
                    gap = r.choice([1, 2, 3, 5, 7, 8, r.randint(9, 90)])
                name = f"{len(counts)} row{'s' * (len(counts) > 1)} at row {first_row}, counts {counts}, gap {gap}"
                sb.add_rows(rows, first_row=first_row, start=sb.next_start + gap, stale=r.random() < 0.3,
                            label=name)
            sb.add_event(random_event(r), start=sb.next_start, label=f"full after {gap_mode}")
            await sb.drain()
    short_found = {n for n in sb.found_seen if n < N_LIST}
    await sb.finish()
    assert short_found == set(range(N_LIST)), f"found counts below 12 not all seen: {sorted(short_found)}"
