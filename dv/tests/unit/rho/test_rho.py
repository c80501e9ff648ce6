from fractions import Fraction

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from backtb import Failures, cycle_now, long_run, pack_tag, resolved, rng, start
from vymodel import rho
from vytb import svpack

PKG = svpack.package()
STORE_WRITE_T = PKG["store_write_t"]
ROW_CTL_T = PKG["row_ctl_t"]
LINK_STATS_T = PKG["link_stats_t"]
RHO_T = PKG["rho_t"]
TAG_T = PKG["event_tag_t"]
CAP_W = PKG["rho_settings_t"].width

EVENT_CLKS = 81
PHASE_STORE_ROW0 = 10  # one clock after row 0 is due
PHASE_RELEASE = 75
PHASE_RHO = 82
N_ROWS = 64
N_PHI = 72
N_LANES = 36
CENTRAL = range(rho.ROW_FIRST, rho.ROW_LAST + 1)
FORWARD = [0, 1, 2, 3, 60, 61, 62, 63]
VERDICTS = range(7)  # good, disabled, length, header, crc, overflow, late
ONE = Fraction(1, 4096)


def check_constants():
    params = PKG.params
    want = {"PHASE_RHO": PHASE_RHO, "PHASE_RELEASE": PHASE_RELEASE, "RHO_THRESHOLDS": 16, "N_LANES": N_LANES,
            "RHO_TOWERS_PER_LANE": rho.LANE_TOWERS, "RHO_FRAC_W": rho.FRAC_W, "RHO_RECIP_SHIFT": rho.RECIP_SHIFT,
            "ROW_CENTRAL_FIRST": rho.ROW_FIRST, "ROW_CENTRAL_LAST": rho.ROW_LAST}
    wrong = {k: (params.get(k), v) for k, v in want.items() if params.get(k) != v}
    assert not wrong, f"package differs from the specification (package, specification): {wrong}"
    assert CAP_W == 4 and RHO_T.width == 52, "rho_settings_t or rho_t changed"


check_constants()


# TOWER WORDS
def word(et, sat=0, extra=0, bad_parity=False):
    """Raw tower word, even parity unless bad_parity."""
    value = (et & 0x3FF) | (extra & 0xF) << 10 | (sat & 1) << 14
    parity = bin(value).count("1") & 1
    return value | (parity ^ int(bad_parity)) << 15


def blank():
    return [[0] * N_PHI for _ in range(N_ROWS)]


def lane_phis(lane):
    return (2 * lane, 2 * lane + 1)


def fill_random(r, rows, cap, rows_used=range(N_ROWS), high=0.15, spread=3):
    """Words around the cap: most at or below it, a few just above, some hard."""
    for row in rows_used:
        for phi in range(N_PHI):
            pick = r.random()
            if pick < high:
                et = r.randrange(cap + 1, 1024)
            else:
                et = max(0, min(1023, cap + r.randint(-cap - 1, spread)))
            rows[row][phi] = word(et, extra=r.randrange(16))
    return rows


class Event:
    def __init__(self, rows, verdicts, bank=0, bcid=0, event_num=0):
        assert len(rows) == N_ROWS and all(len(row) == N_PHI for row in rows)
        assert len(verdicts) == N_LANES
        self.rows = rows
        self.verdicts = list(verdicts)
        self.bank = bank
        self.tag = pack_tag(bcid, event_num, bank)
        self.start = None
        self.cut = False


class Bench:
    def __init__(self, dut, caps=(15, 15)):
        self.dut = dut
        self.r = rng("bench")
        self.fail = Failures(dut._log)
        self.events = []
        self.resets = []           # (first cycle low, cycles)
        self.cap_writes = []       # (cycle, bank, cap)
        self.caps = list(caps)
        self.next_start = None
        self.junk = False
        self.checked = 0
        self.fraction_checked = 0

    # SCHEDULE
    def add(self, ev, gap=EVENT_CLKS):
        """Event gap clocks after the previous one."""
        ev.start = self.next_start
        self.next_start += gap
        self.events.append(ev)
        return ev

    def reset_at(self, ev, phase, cycles=3):
        self.resets.append((ev.start + phase, cycles))

    def set_cap(self, ev, phase, bank, cap):
        self.cap_writes.append((ev.start + phase, bank, cap))

    def caps_at(self, cycle):
        caps = list(self.caps)
        for when, bank, cap in sorted(self.cap_writes):
            if when <= cycle:
                caps[bank] = cap
        return caps

    def build(self):
        stimulus = {}
        expected = {}
        for ev in self.events:
            end = ev.start + PHASE_RELEASE + N_ROWS
            cut_at = min((at for at, _ in self.resets if ev.start <= at < end), default=None)
            ev.cut = cut_at is not None and cut_at <= ev.start + PHASE_RHO
            for row in range(N_ROWS):
                cycle = ev.start + PHASE_STORE_ROW0 + row
                if cut_at is None or cycle < cut_at:
                    value = STORE_WRITE_T.pack(dict(valid=1, row=row, towers=self.pack_row(ev.rows[row])))
                    stimulus.setdefault(cycle, {})["store"] = value
                cycle = ev.start + PHASE_RELEASE + row
                if cut_at is None or cycle < cut_at:
                    value = ROW_CTL_T.pack(dict(valid=1, first=int(row == 0), last=int(row == N_ROWS - 1),
                                                row=row, tag=ev.tag))
                    stimulus.setdefault(cycle, {})["ctl"] = value
            cycle = ev.start + PHASE_RELEASE
            if cut_at is None or cycle < cut_at:
                stimulus.setdefault(cycle, {})["stats"] = LINK_STATS_T.pack(dict(valid=1, verdict=ev.verdicts))
            if not ev.cut:
                cap = self.caps_at(ev.start + PHASE_RELEASE)[ev.bank]
                total, value, good = rho.rho_estimate(ev.rows, ev.verdicts, cap)
                expected[ev.start + PHASE_RHO] = (ev, total, value, good, cap)
        for at, cycles in self.resets:
            for cycle in range(at, at + cycles):
                stimulus.setdefault(cycle, {})["rst"] = 0
                assert not {"store", "ctl", "stats"} & set(stimulus[cycle]), "input during reset"
        return stimulus, expected

    @staticmethod
    def pack_row(words):
        out = 0
        for phi in reversed(range(N_PHI)):
            out = (out << 16) | words[phi]
        return out

    def settings_value(self, caps):
        return (caps[1] << CAP_W) | caps[0]

    # RUN
    async def run(self, tail=40):
        dut = self.dut
        stimulus, expected = self.build()
        last = max([ev.start + PHASE_RELEASE + N_ROWS for ev in self.events] +
                   [at + n for at, n in self.resets]) + tail
        r = self.r
        writes = sorted(self.cap_writes)
        caps = list(self.caps)
        while True:
            await RisingEdge(dut.clk_i)
            cycle = cycle_now() + 1
            if cycle > last:
                break
            while writes and writes[0][0] <= cycle:
                _, bank, cap = writes.pop(0)
                caps[bank] = cap
            now = stimulus.get(cycle, {})
            dut.rst_ni.value = now.get("rst", 1)
            dut.settings_i.value = self.settings_value(caps)
            dut.store_write_i.value = now.get("store", self.idle(r, STORE_WRITE_T))
            dut.row_ctl_i.value = now.get("ctl", self.idle(r, ROW_CTL_T))
            dut.link_stats_i.value = now.get("stats", self.idle(r, LINK_STATS_T))
            await ReadOnly()
            self.observe(cycle, expected.pop(cycle, None), in_reset=not now.get("rst", 1))
        for cycle in sorted(expected):
            self.fail.check(False, f"cycle {cycle}: no rho_o.valid (event at {expected[cycle][0].start})")
        dut._log.info(f"{self.checked} events checked, {self.fraction_checked} against the exact mean")

    def idle(self, r, typ):
        """Not valid: zero, or random other fields with the junk option."""
        if not self.junk:
            return 0
        return r.getrandbits(typ.width - 1)

    def observe(self, cycle, want, in_reset):
        dut = self.dut
        bits = str(dut.rho_o.value)
        assert len(bits) == RHO_T.width
        if not self.fail.check(bits[0] in "01", f"cycle {cycle}: rho_o.valid is {bits[0]}"):
            return
        valid = int(bits[0])
        if in_reset:
            self.fail.check(valid == 0, f"cycle {cycle}: rho_o.valid in reset")
            return
        if want is None:
            self.fail.check(valid == 0, f"cycle {cycle}: rho_o.valid with no event at phase {PHASE_RHO}")
            return
        ev, total, value, good, cap = want
        if not self.fail.check(valid == 1, f"cycle {cycle}: no rho_o.valid for the event started at {ev.start}"):
            return
        out = RHO_T.unpack(resolved(dut.rho_o))
        where = f"cycle {cycle} (event at {ev.start}, bank {ev.bank}, cap {cap}, RHO_SUM {total})"
        sent = TAG_T.unpack(ev.tag)
        self.fail.check(out["tag"] == sent, f"{where}: tag {out['tag']}, sent {sent}")
        self.fail.check(out["good"] == good, f"{where}: G {out['good']}, expected {good}")
        self.fail.check(out["rho"] == value, f"{where}: rho {out['rho']:#06x}, expected {value:#06x}")
        if good:
            mean = Fraction(total, rho.LANE_TOWERS * good)
            seen = Fraction(out["rho"], 4096)
            self.fail.check(out["rho"] == int(mean * 4096) and 0 <= mean - seen < ONE,
                            f"{where}: rho {float(seen)} against the mean {float(mean)}")
            self.fraction_checked += 1
        else:
            self.fail.check(out["rho"] == 0, f"{where}: rho {out['rho']} with no good lane")
        self.checked += 1

    def done(self):
        self.fail.done()


async def setup(dut, caps=(15, 15)):
    dut.settings_i.value = (caps[1] << CAP_W) | caps[0]
    for name in ("store_write_i", "row_ctl_i", "link_stats_i"):
        getattr(dut, name).value = 0
    await start(dut)
    bench = Bench(dut, caps)
    bench.next_start = cycle_now() + 3
    return bench


def all_good():
    return [0] * N_LANES


# TESTS
@cocotb.test()
async def test_rho_caps(dut):
    """Every cap with towers at exactly the cap and one above, in both banks."""
    bench = await setup(dut)
    r = rng("caps")
    for cap in range(16):
        rows = blank()
        for row in CENTRAL:
            for phi in range(N_PHI):
                rows[row][phi] = word(cap if (row + phi) % 3 else cap + 1, extra=r.randrange(16))
        bank = cap & 1
        ev = bench.add(Event(rows, all_good(), bank, bcid=cap, event_num=100 + cap))
        bench.set_cap(ev, 20, bank, cap)
        # only towers above the cap, and one tower at it
        rows = blank()
        for row in CENTRAL:
            for phi in range(N_PHI):
                rows[row][phi] = word(cap + 1 + r.randrange(3))
        rows[r.choice(CENTRAL)][r.randrange(N_PHI)] = word(cap)
        ev = bench.add(Event(rows, all_good(), 1 - bank, bcid=cap, event_num=200 + cap))
        bench.set_cap(ev, 20, 1 - bank, cap)
        # random content near the cap
        ev = bench.add(Event(fill_random(r, blank(), cap), all_good(), bank, event_num=300 + cap))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_parity_saturation(dut):
    """Odd parity gives 0 and the saturation bit 1023, whatever the ET field."""
    bench = await setup(dut, caps=(15, 9))
    r = rng("parity")
    for bank in (0, 1):
        cases = [
            lambda: word(r.randrange(1, 16), bad_parity=True),          # small ET, odd parity
            lambda: word(r.randrange(16, 1024), bad_parity=True),       # big ET, odd parity
            lambda: word(r.randrange(0, 16), sat=1),                     # small ET, saturated
            lambda: word(r.randrange(0, 16), sat=1, bad_parity=True),    # saturated, odd parity
            lambda: word(1023, extra=r.randrange(16), bad_parity=True),
        ]
        for make in cases:
            rows = blank()
            for row in CENTRAL:
                for phi in range(N_PHI):
                    rows[row][phi] = make() if r.random() < 0.7 else word(r.randrange(0, 10))
            bench.add(Event(rows, all_good(), bank, event_num=len(bench.events)))
        # every tower faulty
        for make in cases:
            rows = blank()
            for row in CENTRAL:
                rows[row] = [make() for _ in range(N_PHI)]
            bench.add(Event(rows, all_good(), bank, event_num=len(bench.events)))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_forward_rows(dut):
    """Towers of rows 0 to 3 and 60 to 63 never count."""
    bench = await setup(dut)
    r = rng("forward")
    rows = blank()
    for row in FORWARD:
        rows[row] = [word(15)] * N_PHI
    bench.add(Event(rows, all_good(), 0, event_num=1))
    for row in FORWARD:
        rows = blank()
        rows[row] = [word(r.randrange(1, 16)) for _ in range(N_PHI)]
        bench.add(Event(rows, all_good(), row & 1, event_num=2 + row))
    # edges of the central rows
    for row in (3, 4, 59, 60):
        rows = blank()
        rows[row] = [word(7)] * N_PHI
        bench.add(Event(rows, all_good(), 0, event_num=20 + row))
    rows = fill_random(r, blank(), 15)
    bench.add(Event(rows, all_good(), 1, event_num=99))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_verdicts(dut):
    """Every verdict on one lane and on every lane; the lane's towers drop out."""
    bench = await setup(dut)
    r = rng("verdicts")
    for verdict in VERDICTS[1:]:
        for lane in (0, 17, 35, r.randrange(N_LANES)):
            rows = blank()
            for row in CENTRAL:
                for phi in range(N_PHI):
                    rows[row][phi] = word(r.randrange(0, 4))
                for phi in lane_phis(lane):
                    rows[row][phi] = word(15)
            verdicts = all_good()
            verdicts[lane] = verdict
            bench.add(Event(rows, verdicts, lane & 1, event_num=verdict * 100 + lane))
        rows = fill_random(r, blank(), 15)
        bench.add(Event(rows, [verdict] * N_LANES, 0, event_num=verdict))
    # every kind at once
    rows = fill_random(r, blank(), 15)
    verdicts = [r.choice(VERDICTS) for _ in range(N_LANES)]
    bench.add(Event(rows, verdicts, 1, event_num=999))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_good_count(dut):
    """G from 0 to 36, each against the exact mean, and the largest RHO."""
    bench = await setup(dut)
    r = rng("good")
    for good in range(N_LANES + 1):
        lanes = set(r.sample(range(N_LANES), good))
        verdicts = [0 if lane in lanes else r.randrange(1, 7) for lane in range(N_LANES)]
        rows = fill_random(r, blank(), 15, high=r.choice((0.0, 0.2, 0.6)))
        bench.add(Event(rows, verdicts, good & 1, bcid=good, event_num=good))
    for good in (1, 2, 35, 36):
        # every counted tower at 15, so RHO is 15.0
        lanes = set(r.sample(range(N_LANES), good))
        verdicts = [0 if lane in lanes else 6 for lane in range(N_LANES)]
        rows = blank()
        for row in range(N_ROWS):
            rows[row] = [word(15)] * N_PHI
        bench.add(Event(rows, verdicts, 0, event_num=500 + good))
        # one tower of 1 (smallest nonzero mean)
        rows = blank()
        lane = min(lanes)
        rows[r.choice(CENTRAL)][lane_phis(lane)[r.randrange(2)]] = word(1)
        bench.add(Event(rows, verdicts, 1, event_num=600 + good))
        # one tower short of 15.0
        rows = blank()
        for row in range(N_ROWS):
            rows[row] = [word(15)] * N_PHI
        rows[r.choice(CENTRAL)][lane_phis(lane)[0]] = word(14)
        bench.add(Event(rows, verdicts, 0, event_num=700 + good))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_banks(dut):
    """Two banks with different caps; the tag's bank picks the cap."""
    bench = await setup(dut, caps=(3, 12))
    r = rng("banks")
    for n in range(12):
        rows = fill_random(r, blank(), r.choice((3, 12)), spread=10)
        bench.add(Event(rows, all_good(), r.randrange(2), event_num=n))
    # banks swapped while no event uses them
    first = bench.add(Event(fill_random(r, blank(), 8), all_good(), 0, event_num=20))
    bench.set_cap(first, 10, 0, 12)
    bench.set_cap(first, 10, 1, 0)
    for n in range(6):
        bench.add(Event(fill_random(r, blank(), 12, spread=8), all_good(), n & 1, event_num=21 + n))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_back_to_back(dut):
    """Events every 81 clocks, full then empty, so counts left from one event show in the next."""
    bench = await setup(dut)
    r = rng("back")
    full = blank()
    for row in range(N_ROWS):
        full[row] = [word(15)] * N_PHI
    for n in range(6):
        bench.add(Event(full, all_good(), n & 1, event_num=2 * n))
        bench.add(Event(blank(), all_good(), n & 1, event_num=2 * n + 1))
    for n in range(10):
        rows = fill_random(r, blank(), r.randrange(16))
        bench.add(Event(rows, [0 if r.random() < 0.8 else 4 for _ in range(N_LANES)], r.randrange(2),
                        bcid=r.getrandbits(12), event_num=r.getrandbits(16)))
    # gaps longer than one event
    for gap in (82, 100, 200):
        bench.add(Event(fill_random(r, blank(), 15), all_good(), 0, event_num=gap), gap=gap)
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_reset_mid_event(dut):
    """A reset in the rows, at the release and just before the result; the next event is exact."""
    bench = await setup(dut)
    r = rng("reset")
    full = blank()
    for row in range(N_ROWS):
        full[row] = [word(15)] * N_PHI
    for phase in (12, 42, 73, 75, 76, 81, 82):
        ev = bench.add(Event(full, all_good(), 0, event_num=phase))
        # the events after it start clear of the reset
        bench.reset_at(ev, phase, cycles=3)
        bench.next_start = ev.start + phase + 3 + 2
        bench.add(Event(fill_random(r, blank(), 6), all_good(), 1, event_num=phase + 1))
        bench.add(Event(blank(), all_good(), 0, event_num=phase + 2))
    await bench.run()
    bench.done()


@cocotb.test()
async def test_rho_random(dut):
    """Random events, verdicts, caps and banks; inputs not valid carry random bits."""
    bench = await setup(dut, caps=(7, 11))
    bench.junk = True
    r = rng("random")
    count = 2000 if long_run() else 60
    for n in range(count):
        cap = r.randrange(16)
        rows = fill_random(r, blank(), cap, high=r.random() * 0.5, spread=r.randrange(6))
        for _ in range(r.randrange(40)):
            rows[r.randrange(N_ROWS)][r.randrange(N_PHI)] = r.getrandbits(16)
        verdicts = [0 if r.random() < r.random() + 0.3 else r.randrange(1, 7) for _ in range(N_LANES)]
        bank = r.randrange(2)
        ev = bench.add(Event(rows, verdicts, bank, bcid=r.getrandbits(12), event_num=n & 0xFFFF),
                       gap=EVENT_CLKS if r.random() < 0.9 else EVENT_CLKS + r.randrange(1, 40))
        if r.random() < 0.5:
            bench.set_cap(ev, r.randrange(1, 60), bank, cap)
    await bench.run()
    bench.done()
