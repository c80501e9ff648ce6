import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_jet_list, pack_tag, unpack_tag,
                    pack_sums, pack_masses, pack_cond_event, Settings, pack_banks, Jet, EMPTY,
                    Failures, long_run)
from vymodel.menu import Menu, jet_counts
from vymodel.sums import Sums
from vymodel.mass import Masses

EVENT_CLKS = 81
LAT_LIST_TO_MASS = 11
LAT_MENU = 3
ET_MAX = 0xFFFF
QFLAGS_USED = 0x1FF


def random_list(r):
    count = r.choice([0, 1, 2, 3, 4, 6, 9, 12])
    jets = sorted((Jet(1, 0, r.randint(0, 55), r.randint(0, 71), r.choice([r.randint(0, 300), r.randint(0, ET_MAX)]))
                   for _ in range(count)), key=Jet.key)
    return jets + [EMPTY] * (12 - count)


def random_results(r):
    sums = Sums(ht=r.getrandbits(20), mht_x=0, mht_y=0, mht2=r.getrandbits(41),
                ht_pass=r.getrandbits(4), mht_pass=r.getrandbits(4))
    masses = Masses()
    masses.win_count = [r.choice([0, 0, 1, 2, 5, r.randint(0, 66), 66]) for _ in range(8)]
    masses.code = [r.getrandbits(24) for _ in range(66)]
    masses.deta = [r.randint(0, 55) for _ in range(66)]
    masses.max_code = max(masses.code)
    return sums, masses


def random_menu(r, jets=None):
    s = Settings()
    for c in s.jet_cond:
        c.et = r.choice([0, r.randint(0, 400), r.randint(0, ET_MAX)])
        lo, hi = sorted([r.randint(0, 55), r.randint(0, 55)])
        c.eta_min, c.eta_max = (0, 55) if r.random() < 0.5 else (lo, hi)
        if jets and r.random() < 0.3:
            # a threshold exactly on a listed ET
            c.et = r.choice([j.et for j in jets if j.valid] or [0])
    for item in s.item:
        item.use_jet, item.use_ht, item.use_mht, item.use_mass, item.use_veto = (
            int(r.random() < p) for p in (0.5, 0.3, 0.3, 0.3, 0.3))
        if r.random() < 0.05:
            item.use_jet = item.use_ht = item.use_mht = item.use_mass = item.use_veto = 0
        item.jet_sel, item.jet_min = r.randint(0, 7), r.choice([0, 1, 2, 3, r.randint(0, 15)])
        item.ht_sel, item.mht_sel = r.randint(0, 3), r.randint(0, 3)
        item.win_sel, item.win_min = r.randint(0, 7), r.choice([0, 1, 2, r.randint(0, 127)])
        item.veto_mask = r.choice([0, 1 << r.randint(0, 8), r.getrandbits(16)])
        item.prescale = r.choice([256, 256, 0, 100, 257, 384, 640, r.randint(256, 4096), r.randint(0, (1 << 24) - 1)])
    s.item_mask = r.choice([0, 0, r.getrandbits(32)])
    return s


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = Menu()
        self.fail = Failures(dut._log)
        self.r = rng("driver")
        self.banks = [Settings(), Settings()]
        self.expected = {}
        self.checked = 0
        self.fired = [0] * 32
        self.watcher = cocotb.start_soon(self.monitor())

    def program(self, bank, settings):
        self.banks[bank] = settings
        self.dut.settings_i.value = pack_banks(*self.banks)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.menu_valid_o)
            await ReadOnly()
            cycle = cycle_now()
            self.observe(cycle)
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if resolved(dut.menu_valid_o):
                self.observe(cycle + 1)

    def observe(self, cycle):
        dut = self.dut
        want = self.expected.pop(cycle, None)
        if not self.fail.check(want is not None, f"cycle {cycle}: menu_valid_o without masses {LAT_MENU} clocks before"):
            return
        tag, fired, true, index = want
        got = resolved(dut.menu_fired_o)
        self.fail.check(unpack_tag(resolved(dut.menu_tag_o)) == unpack_tag(tag), f"event {index}: tag")
        self.fail.check(got == fired, f"event {index}: fired {got:08x}, model {fired:08x} (true {true:08x})")
        self.checked += 1
        for i in range(32):
            self.fired[i] += (got >> i) & 1

    async def event(self, jets, sums, masses, flags, bank=None):
        dut = self.dut
        r = self.r
        bank = r.randint(0, 1) if bank is None else bank
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), bank)
        dut.cond_event_i.value = pack_cond_event(tag, flags, r.getrandbits(36), r.randint(0, 4032))
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(jets)
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        await skip(dut, LAT_LIST_TO_MASS - 1)
        dut.sums_valid_i.value = 1
        dut.sums_tag_i.value = tag
        dut.sums_i.value = pack_sums(sums)
        dut.masses_valid_i.value = 1
        dut.masses_tag_i.value = tag
        dut.masses_i.value = pack_masses(masses)
        result = self.model.event(jets, sums, masses, flags, self.banks[bank])
        self.expected[cycle_now() + LAT_MENU] = (tag, result.fired, result.true, self.checked + len(self.expected))
        await RisingEdge(dut.clk_i)
        dut.sums_valid_i.value = 0
        dut.masses_valid_i.value = 0
        await skip(dut, EVENT_CLKS - LAT_LIST_TO_MASS - 2)
        return result

    async def finish(self):
        await skip(self.dut, LAT_MENU + 2)
        self.watcher.cancel()
        for cycle in sorted(self.expected):
            self.fail.check(False, f"cycle {cycle}: no menu_valid_o")
        self.dut._log.info(f"{self.checked} menu results checked")
        self.fail.done()


async def setup(dut):
    dut.settings_i.value = pack_banks(Settings(), Settings())
    for name in ("list_valid_i", "list_tag_i", "list_i", "sums_valid_i", "sums_tag_i", "sums_i",
                 "masses_valid_i", "masses_tag_i", "masses_i", "cond_event_i"):
        getattr(dut, name).value = 0
    await start(dut)
    return Bench(dut)


def flags_of(r):
    return r.choice([0, 0, 1 << r.randint(0, 8), r.getrandbits(9)])


@cocotb.test()
async def random_menus(dut):
    """Random conditions, items, prescalers and masks in both banks."""
    bench = await setup(dut)
    r = rng()
    for k in range(4000 if long_run() else 600):
        jets = random_list(r)
        sums, masses = random_results(r)
        bank = r.randint(0, 1)
        if k % 25 == 0:
            bench.program(bank, random_menu(r, jets))
        await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, bank)
    await bench.finish()


@cocotb.test()
async def terms_at_edges(dut):
    """Each term alone at its edge: counts equal to the minimum, selected pass bits, veto bits."""
    bench = await setup(dut)
    r = rng()
    for k in range(200):
        jets = random_list(r)
        sums, masses = random_results(r)
        s = Settings()
        counts = None
        for c in s.jet_cond:
            c.et = r.choice([j.et for j in jets] + [0, ET_MAX])
        bench.program(0, s)
        counts = jet_counts(jets, s)
        for i, item in enumerate(s.item):
            term = i % 5
            if term == 0:
                item.use_jet, item.jet_sel = 1, r.randint(0, 7)
                item.jet_min = max(0, counts[item.jet_sel] + r.choice([-1, 0, 1]))
            elif term == 1:
                item.use_ht, item.ht_sel = 1, r.randint(0, 3)
            elif term == 2:
                item.use_mht, item.mht_sel = 1, r.randint(0, 3)
            elif term == 3:
                item.use_mass, item.win_sel = 1, r.randint(0, 7)
                item.win_min = max(0, masses.win_count[item.win_sel] + r.choice([-1, 0, 1]))
            else:
                item.use_veto, item.veto_mask = 1, 1 << r.randint(0, 15)
        bench.program(0, s)
        await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, 0)
    await bench.finish()


@cocotb.test()
async def prescaler_ratios(dut):
    """Always-true items with whole and fractional ratios pass exactly once in P on average."""
    bench = await setup(dut)
    ratios = [256, 257, 300, 384, 512, 640, 700, 1000, 1024, 2560 + 128, 0, 100, 255, 4096 + 1,
              25600, 511, 258] + [256 + 17 * k for k in range(15)]
    s = Settings()
    for i, item in enumerate(s.item):
        item.use_veto, item.veto_mask, item.prescale = 1, 0, ratios[i]
    bench.program(0, s)
    bench.program(1, s)
    events = 2560 if long_run() else 1024
    for _ in range(events):
        await bench.event([EMPTY] * 12, Sums(), Masses(), 0)
    await bench.finish()
    for i, ratio in enumerate(ratios):
        p = max(ratio, 256)
        want = (events * 256) // p
        # accumulator starts at zero, so after n true events exactly floor(256 n / P) passed
        bench.fail.check(bench.fired[i] == want, f"item {i} ratio {ratio}: {bench.fired[i]} passes in {events}, want {want}")
    dut._log.info("passes per item: " + ", ".join(f"{ratios[i]}:{bench.fired[i]}" for i in range(32)))
    bench.fail.done()


@cocotb.test()
async def prescaler_ratio_change(dut):
    """A commit lowers and raises ratios while accumulators hold remainders."""
    bench = await setup(dut)
    r = rng()
    high, low = Settings(), Settings()
    for i in range(32):
        for s in (high, low):
            s.item[i].use_veto, s.item[i].veto_mask = 1, 0
        high.item[i].prescale = r.randint(256, 1 << 16)
        low.item[i].prescale = r.choice([256, r.randint(256, 600), (1 << 24) - 1])
    bench.program(0, high)
    bench.program(1, low)
    for k in range(400):
        bank = 0 if (k // 37) % 2 == 0 else 1
        await bench.event([EMPTY] * 12, Sums(), Masses(), 0, bank)
    await bench.finish()


@cocotb.test()
async def reset_clears_prescalers(dut):
    """Accumulators hold remainders, a reset clears them, and the pass pattern starts again."""
    bench = await setup(dut)
    s = Settings()
    for i, item in enumerate(s.item):
        item.use_veto, item.veto_mask, item.prescale = 1, 0, 256 + 37 * i
    bench.program(0, s)
    bench.program(1, s)
    for _ in range(7):
        await bench.event([EMPTY] * 12, Sums(), Masses(), 0)
    await skip(dut, 30)
    await reset(dut, 2)
    bench.model.reset()
    for _ in range(20):
        await bench.event([EMPTY] * 12, Sums(), Masses(), 0)
    await bench.finish()
