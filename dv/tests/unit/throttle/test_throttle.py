import cocotb
from cocotb.triggers import RisingEdge, ReadOnly, Edge, Timer
from cocotb.utils import get_sim_time

from backtb import (start, rng, cycle_now, skip, resolved, pack_tag, unpack_tag, unpack_decision,
                    pack_cond_event, Settings, pack_unit_banks, Failures, long_run, N_TOWERS, CLOCK_NS)
from vymodel.throttle import Throttle, sampled_busy
from vymodel.settings import GLOBAL_BUCKET, N_BUCKETS
from vytb import svpack

EVENT_CLKS = 81
LAT_THROTTLE = 1
# The conditioner's event pulse comes at phase 142, 38 clocks before the menu
# result at phase 180 and 42 clocks after the decision of the event before.
PULSE_LEAD = 38
PULSE_LEAD_MIN = 3  # event pulse to the menu result of the same event
PULSE_GAP_MIN = 1  # decision of the event before to the event pulse
BUSY_LEAD = 8  # busy settles this many clocks before the menu pulse, or at the event pulse when closer
N_ITEMS = 32
PERIOD_PS = round(CLOCK_NS * 1000)
SETTINGS_T = "throttle_settings_t"
BANK_W = svpack.unit_settings(SETTINGS_T).width


def bank_value(settings):
    """Bits of one bank of the settings port."""
    return pack_unit_banks(SETTINGS_T, settings, Settings()) & ((1 << BANK_W) - 1)


def bucket_settings(cost=1500, per_tower=0, credit=12, depth=1511):
    s = Settings()
    s.cost_base, s.cost_per_tower = cost, per_tower
    for b in s.bucket:
        b.credit, b.depth = credit, depth
    return s


def random_settings(r):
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


def random_fired(r):
    fired = 0
    for _ in range(r.choice([0, 1, 1, 2, 5])):
        fired |= 1 << r.randint(0, N_ITEMS - 1)
    return fired


class Bench:
    """Drives one event pulse and one menu result per event and checks each decision against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = Throttle()
        self.fail = Failures(dut._log)
        self.r = rng("driver")
        self.banks = [Settings(), Settings()]
        self.bank_values = [bank_value(s) for s in self.banks]
        self.expected = {}
        self.decisions = []  # (event index, accept, cost)
        self.events = 0
        self.pending = None  # event of the latest pulse, until its menu result
        self.last_decision = None  # clock of the latest decision
        self.watcher = cocotb.start_soon(self.monitor())

    def program(self, bank, settings, value=None):
        """Settings of one bank from this clock on; value is its packed form when the caller has it."""
        self.banks[bank] = settings
        self.bank_values[bank] = bank_value(settings) if value is None else value
        self.dut.settings_i.value = (self.bank_values[1] << BANK_W) | self.bank_values[0]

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

    def pulse(self, zs_count=0, bank=None, flags=0):
        """Event pulse of the conditioner in this clock. The throttle takes the settings of the event's bank
        with it, so the model gets them as they are on the port now."""
        now = cycle_now()
        assert self.pending is None, "test: event pulse before the menu result of the event before"
        assert self.last_decision is None or now - self.last_decision >= PULSE_GAP_MIN, \
            f"test: event pulse {now - self.last_decision} clocks after the decision before"
        bank = self.r.randint(0, 1) if bank is None else bank
        tag = pack_tag(self.r.getrandbits(12), self.events & 0xFFFF, bank)
        lanes = self.r.getrandbits(36)
        self.dut.cond_event_i.value = pack_cond_event(tag, flags, lanes, zs_count)
        self.pending = dict(tag=tag, bank=bank, zs_count=zs_count, flags=flags, lanes=lanes,
                            settings=self.banks[bank].copy(), clock=now)
        return tag

    def pulse_done(self):
        """Valid low from the clock after the pulse, with the tag and count held."""
        p = self.pending
        self.dut.cond_event_i.value = pack_cond_event(p["tag"], p["flags"], p["lanes"], p["zs_count"], valid=0)

    def menu(self, fired, busy):
        """Menu result of the pending event in this clock; busy is the level that the decision must use."""
        dut = self.dut
        p = self.pending
        now = cycle_now()
        assert now - p["clock"] >= PULSE_LEAD_MIN, f"test: menu result {now - p['clock']} clocks after its pulse"
        dut.menu_valid_i.value = 1
        dut.menu_tag_i.value = p["tag"]
        dut.menu_fired_i.value = fired
        ref = self.model.event(fired, p["zs_count"], busy, p["settings"])
        self.last_decision = now + LAT_THROTTLE
        self.expected[self.last_decision] = (p["tag"], fired, ref, self.events)
        self.events += 1
        self.pending = None
        return ref

    def menu_done(self):
        self.dut.menu_valid_i.value = 0
        self.dut.menu_fired_i.value = self.r.getrandbits(32)

    async def event(self, fired, zs_count=0, busy=False, bank=None, flags=0, lead=PULSE_LEAD, span=EVENT_CLKS):
        """One event from its pulse: the event pulse, busy, the menu result lead clocks after the pulse, and
        idle clocks up to span clocks from the pulse."""
        dut = self.dut
        busy_at = lead - min(lead, BUSY_LEAD)
        if busy_at == 0:
            dut.daq_busy_i.value = int(busy)
        self.pulse(zs_count, bank, flags)
        await RisingEdge(dut.clk_i)
        self.pulse_done()
        if busy_at > 0:
            await skip(dut, busy_at - 1)
            dut.daq_busy_i.value = int(busy)
            await skip(dut, lead - busy_at)
        else:
            await skip(dut, lead - 1)
        ref = self.menu(fired, busy)
        await RisingEdge(dut.clk_i)
        self.menu_done()
        await skip(dut, span - lead - 1)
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
    total = 10000 if long_run() else 1500
    for k in range(total):
        bank = r.randint(0, 1)
        if k % 97 == 0:
            bench.program(bank, random_settings(r))
        fired = random_fired(r)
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

    # a menu result that arrives with the reset gives no decision
    tag = bench.pulse(0, 0)
    await RisingEdge(dut.clk_i)
    bench.pulse_done()
    await skip(dut, PULSE_LEAD_MIN - 1)
    dut.menu_valid_i.value = 1
    dut.menu_tag_i.value = tag
    dut.menu_fired_i.value = 1 << 9
    await Timer(PERIOD_PS // 2, unit="ps")
    await reset_mid_clock(bench)

    # an accept whose charge and history shift are still due when the reset asserts
    free = bucket_settings(cost=1500, credit=65535, depth=1511)
    bench.program(1, free)
    await RisingEdge(dut.clk_i)
    bench.pulse(0, 1)
    await RisingEdge(dut.clk_i)
    bench.pulse_done()
    await skip(dut, PULSE_LEAD_MIN - 1)
    cut = bench.events
    bench.fail.check(bench.menu(1 << 9, False).accept, "test: the model does not accept the cut event")
    await RisingEdge(dut.clk_i)
    bench.menu_done()
    await Timer(PERIOD_PS // 2, unit="ps")
    await reset_mid_clock(bench)
    bench.program(1, s)

    released = bench.events
    for _ in range(130):
        await bench.event(1 << 9)
    await bench.finish()
    seen = [index for index, accept, _ in bench.decisions if accept]
    dut._log.info(f"accepts at events {seen}")
    bench.fail.check(seen == [124, cut, released + 124],
                     f"accepts at {seen}, expected 124, the cut event {cut}, and 124 events after the reset")
    bench.fail.done()


async def reset_mid_clock(bench, cycles=2):
    """Reset asserted now, in the middle of a clock, held for the given edges and released at an edge."""
    dut = bench.dut
    dut.rst_ni.value = 0
    bench.model.reset()
    bench.pending = None
    bench.last_decision = None
    await RisingEdge(dut.clk_i)
    dut.menu_valid_i.value = 0
    for _ in range(cycles - 1):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


BUSY_SPAN = 5  # busy changes in every clock from 5 before to 5 after the decision


async def busy_wave_event(bench, fired, levels_by_offset, before, after, zs_count=0, bank=0):
    """One event with busy driven clock by clock: levels_by_offset maps an offset from the
    decision clock (-5 to 5) to the level in that clock, before and after hold outside them."""
    dut = bench.dut
    first = cycle_now()
    menu = first + PULSE_LEAD
    decision = menu + LAT_THROTTLE

    def level(clock):
        offset = clock - decision
        return levels_by_offset.get(offset, before if offset < -BUSY_SPAN else after)

    busy = sampled_busy(level, decision)
    dut.daq_busy_i.value = before
    bench.pulse(zs_count, bank)
    await RisingEdge(dut.clk_i)
    bench.pulse_done()
    await skip(dut, decision - BUSY_SPAN - first - 1)
    for clock in range(decision - BUSY_SPAN, decision + BUSY_SPAN + 1):
        if clock > decision - BUSY_SPAN:
            await RisingEdge(dut.clk_i)
        dut.daq_busy_i.value = level(clock)
        if clock == menu:
            bench.menu(fired, busy)
        elif clock == menu + 1:
            bench.menu_done()
    await skip(dut, EVENT_CLKS - (decision + BUSY_SPAN - first))
    return busy


@cocotb.test()
async def busy_every_clock_near_decision(dut):
    """DAQ busy changes in every clock from 5 before to 5 after the decision, in single pulses,
    single gaps, alternating and random patterns; only the level of the clock 3 before the
    decision (phase 178 at the top) may count."""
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


# PULSE AND MENU DISTANCES
@cocotb.test()
async def minimum_pulse_distances(dut):
    """Menu results 3 clocks after their event pulse and event pulses 1 clock after the decision
    before, each alone and both together, with random buckets, rules, busy and items and the banks
    rewritten between events."""
    bench = await setup(dut)
    r = rng("minimum_distances")
    chip_gap = EVENT_CLKS - PULSE_LEAD - LAT_THROTTLE
    shapes = [(PULSE_LEAD_MIN, PULSE_GAP_MIN), (PULSE_LEAD_MIN, PULSE_GAP_MIN), (PULSE_LEAD_MIN, chip_gap),
              (PULSE_LEAD, PULSE_GAP_MIN), (PULSE_LEAD_MIN + 1, PULSE_GAP_MIN),
              (PULSE_LEAD_MIN, PULSE_GAP_MIN + 1), (r.randint(PULSE_LEAD_MIN, 12), r.randint(PULSE_GAP_MIN, 8))]
    bench.program(0, random_settings(r))
    bench.program(1, random_settings(r))
    leads = set()
    for k in range(3000 if long_run() else 800):
        bank = r.randint(0, 1)
        if k % 23 == 0:
            bench.program(bank, random_settings(r))
        lead, gap = r.choice(shapes)
        leads.add((lead, gap))
        await bench.event(random_fired(r), zs_count=r.choice([0, 5, 100, N_TOWERS, r.randint(0, N_TOWERS)]),
                          busy=r.random() < 0.1, bank=bank, lead=lead, span=lead + LAT_THROTTLE + gap)
    await bench.finish()
    accepts = sum(1 for d in bench.decisions if d[1])
    bench.fail.check(len(bench.decisions) == bench.events, f"{len(bench.decisions)} decisions for "
                                                           f"{bench.events} events")
    bench.fail.check(0 < accepts < len(bench.decisions), f"test: {accepts} accepts in {len(bench.decisions)} events")
    bench.fail.check((PULSE_LEAD_MIN, PULSE_GAP_MIN) in leads, "test: no event at both minimum distances")
    bench.fail.done()


@cocotb.test()
async def back_to_back_minimum_spacing(dut):
    """Events 5 clocks apart, the closest that the pulse distances allow: the accept every 125 events,
    rules of short windows whose ageing and accept shifts fall in adjacent clocks, and random traffic."""
    bench = await setup(dut)
    r = rng("back_to_back")
    lead, span = PULSE_LEAD_MIN, PULSE_LEAD_MIN + LAT_THROTTLE + PULSE_GAP_MIN

    # steady accepts
    s = bucket_settings()
    bench.program(0, s)
    bench.program(1, s)
    for _ in range(400):
        await bench.event(1 << 5, lead=lead, span=span)
    seen = [index for index, accept, _ in bench.decisions if accept]
    bench.fail.check(seen == [124, 249, 374], f"accepts at {seen}, want 124, 249 and 374")

    # short rule windows against free buckets
    rules = bucket_settings(cost=0, credit=0, depth=0)
    for index, (n, w) in enumerate([(1, 2), (2, 3), (3, 5), (1, 1)]):
        rules.rule[index].enable, rules.rule[index].max_accepts, rules.rule[index].window = int(index < 3), n, w
    bench.program(0, rules)
    bench.program(1, rules)
    first = bench.events
    for _ in range(200):
        await bench.event(1 if r.random() < 0.9 else 0, busy=r.random() < 0.05, lead=lead, span=span)
    ruled = [index for index, accept, _ in bench.decisions if accept and index >= first]
    bench.fail.check(len(ruled) > 40, f"test: {len(ruled)} accepts under the short rules")

    # random settings and traffic
    for k in range(1500 if long_run() else 500):
        bank = r.randint(0, 1)
        if k % 31 == 0:
            bench.program(bank, random_settings(r))
        await bench.event(random_fired(r), zs_count=r.choice([0, 5, 100, r.randint(0, N_TOWERS)]),
                          busy=r.random() < 0.1, bank=bank, lead=lead, span=span)
    await bench.finish()
    bench.fail.check(len(bench.decisions) == bench.events, f"{len(bench.decisions)} decisions for "
                                                           f"{bench.events} events")
    bench.fail.done()


# SETTINGS AFTER THE EVENT PULSE
SETTINGS_POOL = 24


@cocotb.test()
async def settings_changed_after_pulse(dut):
    """Settings rewritten in every clock from the event pulse to the clock after the decision: the
    other bank from the pulse on, and in the second half also the event's own bank from the clock
    after the pulse. The decision must use the event's bank as it was at the pulse."""
    bench = await setup(dut)
    r = rng("settings_after_pulse")
    pool = [random_settings(r) for _ in range(SETTINGS_POOL)]
    for k in range(SETTINGS_POOL // 2):
        pool[k].cost_base, pool[k].cost_per_tower = r.randint(0, 200), 0
    packed = [bank_value(s) for s in pool]
    events = 300 if long_run() else 120
    own_bank_from = events // 2
    for k in range(events):
        bank = r.randint(0, 1)
        lead = r.choice([PULSE_LEAD_MIN, PULSE_LEAD_MIN + 1, 12, PULSE_LEAD])
        gap = r.choice([PULSE_GAP_MIN, PULSE_GAP_MIN + 1, 20])
        busy = r.random() < 0.1
        chosen = r.randrange(SETTINGS_POOL)
        bench.program(bank, pool[chosen], packed[chosen])
        dut.daq_busy_i.value = int(busy)
        bench.pulse(r.choice([0, 5, 100, r.randint(0, N_TOWERS)]), bank)
        first = cycle_now()
        for clock in range(first, first + lead + LAT_THROTTLE + gap):
            if clock > first:
                await RisingEdge(dut.clk_i)
            if clock == first + 1:
                bench.pulse_done()
            if clock == first + lead:
                bench.menu(random_fired(r), busy)
            elif clock == first + lead + 1:
                bench.menu_done()
            if clock <= first + lead + LAT_THROTTLE + 1:
                other = r.randrange(SETTINGS_POOL)
                bench.program(1 - bank, pool[other], packed[other])
                if k >= own_bank_from and clock > first:
                    own = r.randrange(SETTINGS_POOL)
                    bench.program(bank, pool[own], packed[own])
        await RisingEdge(dut.clk_i)
    await bench.finish()
    accepts = sum(1 for d in bench.decisions if d[1])
    bench.fail.check(len(bench.decisions) == events, f"{len(bench.decisions)} decisions for {events} events")
    bench.fail.check(0 < accepts < events, f"test: {accepts} accepts in {events} events")
    bench.fail.done()


# BUSY BETWEEN EDGES
def busy_level(changes, base, at):
    """Level of a busy wave just before time at, from its changes (time, level) and its base level."""
    level = base
    for when, value in sorted(changes):
        if when < at:
            level = value
    return level


def busy_patterns(r):
    """Busy waves as (base, changes) with times in clocks from the sampling edge, none within an
    eighth of a clock of an edge."""
    out = []
    for base in (0, 1):
        other = 1 - base
        # a pulse or gap of half a clock around each edge from 2 before to 2 after
        for edge in (-2, -1, 0, 1, 2):
            out.append((base, [(edge - 0.25, other), (edge + 0.25, base)]))
        # a pulse or gap inside each clock, touching no edge
        for clock in (-2, -1, 0, 1):
            out.append((base, [(clock + 0.25, other), (clock + 0.75, base)]))
        # one change a quarter clock before and after the edge
        out.append((base, [(-0.25, other)]))
        out.append((base, [(0.25, other)]))
    for _ in range(24):
        times = sorted({round(r.choice([-2, -1, 0, 1, 2]) + r.choice([-0.375, -0.25, 0.25, 0.375, 0.5]), 3)
                        for _ in range(r.randint(1, 8))})
        out.append((r.randint(0, 1), [(t, r.randint(0, 1)) for t in times]))
    return out


async def drive_busy(dut, changes):
    """Drive busy at absolute times in ps."""
    for when, level in sorted(changes):
        await Timer(when - get_sim_time(unit="ps"), unit="ps")
        dut.daq_busy_i.value = level


@cocotb.test()
async def busy_between_edges(dut):
    """DAQ busy changing between clock edges around the edge that samples it, three before the
    decision pulse: half-clock pulses and gaps around each edge from two before to two after it,
    pulses inside a clock, single changes a quarter clock either side, and random trains, with the
    menu result at the chip distance and at the minimum after the event pulse."""
    bench = await setup(dut)
    s = bucket_settings(cost=100, credit=200, depth=2000)
    bench.program(0, s)
    bench.program(1, s)
    r = rng("busy_between_edges")
    patterns = busy_patterns(r)
    if long_run():
        patterns += busy_patterns(r)
    vetoed = 0
    for index, (base, wave) in enumerate(patterns):
        for lead in (PULSE_LEAD_MIN, PULSE_LEAD):
            # the wave starts a clock before the pulse, since it reaches back past the pulse at the
            # minimum distance
            dut.daq_busy_i.value = base
            now_ps = get_sim_time(unit="ps")
            first = cycle_now() + 1
            menu = first + lead
            decision = menu + LAT_THROTTLE
            sampling = decision - 2  # index of the edge that ends the clock three before the decision

            def edge_ps(edge):
                return now_ps + (edge - first + 1) * PERIOD_PS

            changes = [(edge_ps(sampling) + round(t * PERIOD_PS), level) for t, level in wave]
            busy = sampled_busy(lambda clock: busy_level(changes, base, edge_ps(clock + 1)), decision)
            bench.fail.check(busy == busy_level(wave, base, 0), "test: model and wave differ on the sampled level")
            driver = cocotb.start_soon(drive_busy(dut, changes))
            await RisingEdge(dut.clk_i)
            bench.pulse(r.choice([0, 50]), index % 2)
            await RisingEdge(dut.clk_i)
            bench.pulse_done()
            await skip(dut, lead - 1)
            bench.menu(r.choice([1 << 4, 0xFFFFFFFF]), busy)
            await RisingEdge(dut.clk_i)
            bench.menu_done()
            await skip(dut, 3)
            await driver
            dut.daq_busy_i.value = 0
            await skip(dut, r.choice([0, 10]))
            vetoed += int(busy)
    await bench.finish()
    runs = 2 * len(patterns)
    dut._log.info(f"{runs} busy waves, {vetoed} with busy at the sampling edge")
    bench.fail.check(len(bench.decisions) == runs, f"{len(bench.decisions)} decisions for {runs} events")
    bench.fail.check(0 < vetoed < runs, "test: busy waves do not mix sampled levels")
    bench.fail.done()
