import cocotb
from cocotb.triggers import RisingEdge, ReadOnly, Edge

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_tag, unpack_tag, unpack_decision,
                    pack_cond_event, Settings, pack_unit_banks, Failures, long_run, N_TOWERS)
from vymodel.throttle import Throttle, sampled_busy
from vymodel.settings import GLOBAL_BUCKET, N_BUCKETS

EVENT_CLKS = 81
LAT_THROTTLE = 3
BUSY_LEAD = 8  # busy settles this many clocks before the menu pulse
N_ITEMS = 32


def bucket_settings(cost=1500, per_tower=0, credit=12, depth=1511):
    s = Settings()
    s.cost_base, s.cost_per_tower = cost, per_tower
    for b in s.bucket:
        b.credit, b.depth = credit, depth
    return s


class Bench:
    """Drives one menu result per event and checks each decision against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = Throttle()
        self.fail = Failures(dut._log)
        self.r = rng("driver")
        self.banks = [Settings(), Settings()]
        self.expected = {}
        self.decisions = []  # (event index, accept, cost)
        self.events = 0
        self.watcher = cocotb.start_soon(self.monitor())

    def program(self, bank, settings):
        self.banks[bank] = settings
        self.dut.settings_i.value = pack_unit_banks("throttle_settings_t", *self.banks)

    async def monitor(self):
        """Wakes on any change of decision_o, and checks the clock after a pulse too."""
        dut = self.dut
        while True:
            await Edge(dut.decision_o)
            await ReadOnly()
            d = unpack_decision(resolved(dut.decision_o))
            if not d["valid"]:
                continue
            cycle = cycle_now()
            self.observe(cycle, d)
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            d = unpack_decision(resolved(dut.decision_o))
            if d["valid"]:
                self.observe(cycle + 1, d)

    def observe(self, cycle, d):
        want = self.expected.pop(cycle, None)
        if not self.fail.check(want is not None, f"cycle {cycle}: decision without a menu pulse {LAT_THROTTLE} clocks before"):
            return
        tag, fired, ref, index = want
        got = (d["accept"], d["fired"], d["eligible"], d["veto"])
        exp = (int(ref.accept), fired, ref.eligible, ref.veto)
        self.fail.check(unpack_tag(tag) == d["tag"], f"event {index}: tag {d['tag']}, sent {unpack_tag(tag)}")
        self.fail.check(got == exp, f"event {index}: accept, fired, eligible, veto = "
                                    f"{d['accept']}, {d['fired']:08x}, {d['eligible']:08x}, {d['veto']:04b}; model "
                                    f"{int(ref.accept)}, {fired:08x}, {ref.eligible:08x}, {ref.veto:04b} "
                                    f"(cost {ref.cost}, levels {ref.levels_before[GLOBAL_BUCKET]} global)")
        self.decisions.append((index, d["accept"], ref.cost))

    async def event(self, fired, zs_count=0, busy=False, bank=None, flags=0):
        """One event: busy and cond event first, then the menu pulse."""
        dut = self.dut
        bank = self.r.randint(0, 1) if bank is None else bank
        tag = pack_tag(self.r.getrandbits(12), self.events & 0xFFFF, bank)
        dut.daq_busy_i.value = int(busy)
        dut.cond_event_i.value = pack_cond_event(tag, flags, self.r.getrandbits(36), zs_count)
        await skip(dut, BUSY_LEAD)
        dut.menu_valid_i.value = 1
        dut.menu_tag_i.value = tag
        dut.menu_fired_i.value = fired
        ref = self.model.event(fired, zs_count, busy, self.banks[bank])
        self.expected[cycle_now() + LAT_THROTTLE] = (tag, fired, ref, self.events)
        self.events += 1
        await RisingEdge(dut.clk_i)
        dut.menu_valid_i.value = 0
        dut.menu_fired_i.value = self.r.getrandbits(32)
        await skip(dut, EVENT_CLKS - BUSY_LEAD - 1)
        return ref

    async def finish(self):
        await skip(self.dut, LAT_THROTTLE + 2)
        self.watcher.cancel()
        for cycle in sorted(self.expected):
            self.fail.check(False, f"cycle {cycle}: no decision {LAT_THROTTLE} clocks after the menu pulse")
        self.dut._log.info(f"{len(self.decisions)} decisions checked, "
                           f"{sum(1 for d in self.decisions if d[1])} accepts")

    def accepted_bytes_bound(self, credit, depth, spans=(1, 2, 10, 125, 126, 500)):
        """Accepted bytes over any run of T events stay within credit * T + depth."""
        spent = [cost if accept else 0 for _, accept, cost in self.decisions]
        for span in spans:
            if span > len(spent):
                continue
            total = sum(spent[:span])
            worst = total
            for k in range(span, len(spent)):
                total += spent[k] - spent[k - span]
                worst = max(worst, total)
            self.fail.check(worst <= credit * span + depth,
                            f"{worst} bytes accepted in {span} events, bound {credit * span + depth}")


async def setup(dut):
    dut.settings_i.value = pack_unit_banks("throttle_settings_t", Settings(), Settings())
    dut.menu_valid_i.value = 0
    dut.menu_tag_i.value = 0
    dut.menu_fired_i.value = 0
    dut.cond_event_i.value = 0
    dut.daq_busy_i.value = 0
    await start(dut)
    return Bench(dut)


@cocotb.test()
async def steady_125(dut):
    """Cost 1,500, credit 12 and depth 1,511: one accept every 125 events once the level is there."""
    bench = await setup(dut)
    s = bucket_settings()
    bench.program(0, s)
    bench.program(1, s)
    accepts = []
    total = 3000 if long_run() else 1000
    for k in range(total):
        d = await bench.event(1 << 5)
        if d.accept:
            accepts.append(k)
    await bench.finish()
    seen = [index for index, accept, _ in bench.decisions if accept]
    dut._log.info(f"accepts at events {seen}")
    gaps = {b - a for a, b in zip(seen, seen[1:])}
    bench.fail.check(seen[:1] == [124] and gaps == {125}, f"accepts at {seen}, model {accepts}")
    bench.accepted_bytes_bound(12, 1511)
    bench.fail.done()


@cocotb.test()
async def depth_and_credit_edges(dut):
    """Depth below the cost never accepts, the global bucket limits while item buckets fill, and the
    zero-suppressed count runs up to every tower against a bucket at the smallest legal depth."""
    bench = await setup(dut)
    shallow = bucket_settings(cost=100, credit=30, depth=99)
    bench.program(0, shallow)
    for _ in range(8):
        await bench.event(0xFFFFFFFF)
    limited = bucket_settings(cost=100, credit=1000, depth=5000)
    limited.bucket[GLOBAL_BUCKET].credit = 40
    limited.bucket[GLOBAL_BUCKET].depth = 500
    limited.bucket[3].credit = 10
    bench.program(1, limited)
    for _ in range(30):
        await bench.event((1 << 3) | (1 << 9), bank=1)
    # zero-suppressed count in the cost, up to the largest
    per_tower = bucket_settings(cost=50, per_tower=2, credit=3000, depth=9000)
    bench.program(0, per_tower)
    for zs in (0, 1, N_TOWERS, N_TOWERS - 1, 4032, 1000, 3000, 2, 4032):
        await bench.event(1, zs_count=zs, bank=0)
    # buckets at the smallest legal depth for an event of every tower
    exact = bucket_settings(cost=50, per_tower=2, credit=10, depth=50 + 2 * N_TOWERS - 1 + 10)
    bench.program(1, exact)
    for zs in (N_TOWERS, N_TOWERS, 0, N_TOWERS - 1, N_TOWERS, 4032, N_TOWERS):
        await bench.event(1, zs_count=zs, bank=1)
    # the largest cost against a full 24-bit bucket, where level plus credit needs 25 bits
    widest = bucket_settings(cost=65535, per_tower=255, credit=65535, depth=(1 << 24) - 1)
    bench.program(1, widest)
    for k in range(300):
        await bench.event(1 if k % 40 == 39 else 0, zs_count=N_TOWERS, bank=1)
    await bench.finish()
    bench.fail.done()


@cocotb.test()
async def trigger_rules(dut):
    """Rules at their window edges, alone and together, against free buckets."""
    bench = await setup(dut)
    cases = [(1, 1), (1, 2), (2, 5), (3, 3), (16, 20), (2, 150)]
    if long_run():
        cases.append((4, 4095))
    for n, w in cases:
        s = bucket_settings(cost=0, credit=0, depth=0)
        s.rule[0].enable, s.rule[0].max_accepts, s.rule[0].window = 1, n, w
        s.rule[2].enable, s.rule[2].max_accepts, s.rule[2].window = 0, 1, 100
        bank = len(bench.decisions) % 2
        bench.program(bank, s)
        for k in range(max(3 * w, 12) if w < 100 else w + 250):
            await bench.event(1 if bench.r.random() < 0.8 else 0, bank=bank)
    both = bucket_settings(cost=0, credit=0, depth=0)
    for index, (n, w) in enumerate([(2, 6), (3, 10), (1, 3), (5, 30)]):
        both.rule[index].enable, both.rule[index].max_accepts, both.rule[index].window = 1, n, w
    bench.program(0, both)
    for _ in range(80):
        await bench.event(1, bank=0)
    await bench.finish()
    bench.fail.done()


@cocotb.test()
async def busy_and_veto_causes(dut):
    """DAQ busy toggling and every mix of veto causes."""
    bench = await setup(dut)
    s = bucket_settings(cost=100, credit=60, depth=400)
    s.bucket[7].credit = 0
    s.rule[1].enable, s.rule[1].max_accepts, s.rule[1].window = 1, 1, 3
    bench.program(0, s)
    bench.program(1, s)
    for k in range(120):
        busy = bench.r.random() < 0.3
        fired = bench.r.choice([0, 1 << 7, 1 << 2, (1 << 7) | (1 << 2), 0xFFFFFFFF])
        await bench.event(fired, zs_count=0, busy=busy)
    await bench.finish()
    bench.fail.done()


@cocotb.test()
async def random_buckets(dut):
    """Random costs, credits, depths, rules, busy and fired items with bank changes."""
    bench = await setup(dut)
    r = rng()

    def random_settings():
        s = bucket_settings(cost=r.randint(0, 3000), per_tower=r.choice([0, 0, 1, 3]),
                            credit=r.randint(0, 800), depth=r.randint(0, 20000))
        for b in range(N_BUCKETS):
            if r.random() < 0.5:
                s.bucket[b].credit = r.randint(0, 3000)
                s.bucket[b].depth = r.randint(0, 1 << 16)
        for rule in s.rule:
            rule.enable = int(r.random() < 0.4)
            rule.max_accepts = r.randint(1, 16)
            rule.window = r.choice([1, 2, 3, r.randint(1, 40), r.randint(1, 4095)])
        return s

    total = 10000 if long_run() else 1500
    global_cfg = None
    for k in range(total):
        bank = r.randint(0, 1)
        if k % 97 == 0:
            bench.program(bank, random_settings())
            global_cfg = None
        fired = 0
        for _ in range(r.choice([0, 1, 1, 2, 5])):
            fired |= 1 << r.randint(0, N_ITEMS - 1)
        await bench.event(fired, zs_count=r.choice([0, 5, 100, r.randint(0, N_TOWERS)]),
                          busy=r.random() < 0.1, bank=bank)
    await bench.finish()
    bench.fail.done()


@cocotb.test()
async def bucket_bounds_fixed(dut):
    """One settings set for a long stretch: the accepted-bytes bound over every window."""
    bench = await setup(dut)
    r = rng()
    s = bucket_settings(cost=300, per_tower=1, credit=90, depth=4400)
    bench.program(0, s)
    bench.program(1, s)
    for _ in range(3000 if long_run() else 400):
        await bench.event(r.getrandbits(32), zs_count=r.choice([0, 10, 200, N_TOWERS]), busy=r.random() < 0.05)
    await bench.finish()
    bench.accepted_bytes_bound(90, 4400)
    bench.fail.done()


@cocotb.test()
async def reset_restarts_buckets(dut):
    """A reset empties the buckets and the rule history, so accepts restart as after power-up."""
    bench = await setup(dut)
    s = bucket_settings()
    s.rule[0].enable, s.rule[0].max_accepts, s.rule[0].window = 1, 1, 300
    bench.program(0, s)
    bench.program(1, s)
    for _ in range(200):
        await bench.event(1 << 9)
    # a menu result in flight at the reset gives no decision
    await RisingEdge(dut.clk_i)
    dut.menu_valid_i.value = 1
    dut.menu_fired_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.menu_valid_i.value = 0
    await reset(dut, 2)
    bench.model.reset()
    for _ in range(130):
        await bench.event(1 << 9)
    await bench.finish()
    seen = [index for index, accept, _ in bench.decisions if accept]
    dut._log.info(f"accepts at events {seen}")
    bench.fail.check(seen == [124, 324], f"accepts at {seen}, expected 124 and 124 events after the reset")
    bench.fail.done()


BUSY_SPAN = 5  # busy changes in every clock from 5 before to 5 after the decision


async def busy_wave_event(bench, fired, levels_by_offset, before, after, zs_count=0, bank=0):
    """One event with busy driven clock by clock: levels_by_offset maps an offset from the
    decision clock (-5 to 5) to the level in that clock, before and after hold outside them."""
    dut = bench.dut
    tag = pack_tag(bench.r.getrandbits(12), bench.events & 0xFFFF, bank)
    dut.cond_event_i.value = pack_cond_event(tag, 0, bench.r.getrandbits(36), zs_count)
    dut.daq_busy_i.value = before
    await skip(dut, BUSY_LEAD)
    menu = cycle_now()
    decision = menu + LAT_THROTTLE
    levels = {}
    for clock in range(menu, decision + BUSY_SPAN + 1):
        if clock > menu:
            await RisingEdge(dut.clk_i)
        offset = clock - decision
        level = levels_by_offset.get(offset, before if offset < -BUSY_SPAN else after)
        dut.daq_busy_i.value = level
        levels[clock] = level
        if clock == menu:
            dut.menu_valid_i.value = 1
            dut.menu_tag_i.value = tag
            dut.menu_fired_i.value = fired
            busy = sampled_busy(lambda c: levels.get(c, before), decision)
            ref = bench.model.event(fired, zs_count, busy, bench.banks[bank])
            bench.expected[decision] = (tag, fired, ref, bench.events)
            bench.events += 1
        elif clock == menu + 1:
            dut.menu_valid_i.value = 0
            dut.menu_fired_i.value = bench.r.getrandbits(32)
    await skip(dut, EVENT_CLKS - BUSY_LEAD - (decision + BUSY_SPAN - menu))
    return busy


@cocotb.test()
async def busy_every_clock_near_decision(dut):
    """DAQ busy changes in every clock from 5 before to 5 after the decision, in single pulses,
    single gaps, alternating and random patterns; only the level of the clock 3 before the
    decision (phase 182 at the top) may count."""
    bench = await setup(dut)
    s = bucket_settings(cost=200, credit=120, depth=2000)
    s.rule[0].enable, s.rule[0].max_accepts, s.rule[0].window = 1, 2, 4
    bench.program(0, s)
    bench.program(1, s)
    offsets = range(-BUSY_SPAN, BUSY_SPAN + 1)
    patterns = []
    for hot in offsets:
        patterns.append(({o: int(o == hot) for o in offsets}, 0, 0))
        patterns.append(({o: int(o != hot) for o in offsets}, 1, 1))
    for first in (0, 1):
        patterns.append(({o: (o + BUSY_SPAN + first) % 2 for o in offsets}, 1 - first, first))
    r = rng("busy_wave")
    for _ in range(300 if long_run() else 60):
        patterns.append(({o: r.randint(0, 1) for o in offsets}, r.randint(0, 1), r.randint(0, 1)))
    vetoed = 0
    for index, (wave, before, after) in enumerate(patterns):
        fired = r.choice([1 << 4, (1 << 4) | (1 << 17), 0xFFFFFFFF])
        busy = await busy_wave_event(bench, fired, wave, before, after, zs_count=r.choice([0, 50, 400]),
                                     bank=index % 2)
        vetoed += int(busy)
    await bench.finish()
    dut._log.info(f"{len(patterns)} busy patterns, {vetoed} with busy at the sampled clock")
    bench.fail.check(len(bench.decisions) == len(patterns), f"{len(bench.decisions)} decisions for "
                                                          f"{len(patterns)} events")
    bench.fail.check(0 < vetoed < len(patterns), "busy patterns do not mix sampled levels")
    bench.fail.done()


RULE_MAX_FIELD = 31  # largest MAX_ACCEPTS the 5-bit field holds
RULE_WINDOW_FIELD = 4095


@cocotb.test()
async def rule_fields_out_of_range(dut):
    """MAX_ACCEPTS above 16, MAX_ACCEPTS 0, WINDOW 0 and the largest WINDOW, alone, beside other
    rules and with the two banks holding different limits."""
    bench = await setup(dut)
    r = rng("rule_fields")
    fire_rates = {"every": 1.0, "most": 0.8, "half": 0.5}

    # one rule at a time, the largest window first while the history is empty
    cases = [(RULE_MAX_FIELD, RULE_WINDOW_FIELD, "every"), (20, 30, "every"), (RULE_MAX_FIELD, 24, "most"),
             (17, 20, "half"), (16, 30, "every"), (2, 0, "every"), (RULE_MAX_FIELD, 0, "most"),
             (0, 5, "every"), (0, 0, "every"), (0, RULE_WINDOW_FIELD, "most"), (1, RULE_WINDOW_FIELD, "every")]
    for n, w, rate in cases:
        s = bucket_settings(cost=0, credit=0, depth=0)
        s.rule[1].enable, s.rule[1].max_accepts, s.rule[1].window = 1, n, w
        bank = len(bench.decisions) % 2
        bench.program(bank, s)
        span = 3 * w if 0 < w < 100 else 40
        accepted = 0
        for _ in range(span):
            d = await bench.event(int(r.random() < fire_rates[rate]), bank=bank)
            accepted += int(d.accept)
        dut._log.info(f"MAX_ACCEPTS {n}, WINDOW {w}: model accepts {accepted} of {span} events")

    # a zero window and a limit above 16 beside limiting rules
    mixed = bucket_settings(cost=0, credit=0, depth=0)
    for index, (n, w) in enumerate([(20, 0), (2, 5), (RULE_MAX_FIELD, 40), (0, 0)]):
        mixed.rule[index].enable, mixed.rule[index].max_accepts, mixed.rule[index].window = int(index < 3), n, w
    bench.program(0, mixed)
    for _ in range(100):
        await bench.event(1, bank=0)

    # banks with different limits share one accept history
    for bank, (n, w) in enumerate([(RULE_MAX_FIELD, 30), (3, 0)]):
        s = bucket_settings(cost=0, credit=0, depth=0)
        s.rule[3].enable, s.rule[3].max_accepts, s.rule[3].window = 1, n, w
        bench.program(bank, s)
    for _ in range(150):
        await bench.event(r.choice([0, 1, 1, 1 << 30, 0xFFFFFFFF]), busy=r.random() < 0.05,
                          bank=int(r.random() < 0.3))

    # the largest window reopening after 4,095 events
    if long_run():
        for n in (RULE_MAX_FIELD, 1):
            s = bucket_settings(cost=0, credit=0, depth=0)
            s.rule[0].enable, s.rule[0].max_accepts, s.rule[0].window = 1, n, RULE_WINDOW_FIELD
            bench.program(0, s)
            bench.program(1, s)
            for _ in range(RULE_WINDOW_FIELD + 40):
                await bench.event(1)

    await bench.finish()
    bench.fail.check(len(bench.decisions) == bench.events, f"{len(bench.decisions)} decisions for "
                                                           f"{bench.events} events")
    bench.fail.done()
