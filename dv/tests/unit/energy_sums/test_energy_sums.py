import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_jet_list, pack_tag, unpack_tag,
                    unpack_sums, Settings, pack_unit_banks, Jet, EMPTY, Failures, long_run, ROW_LAST,
                    ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST)
from vymodel.sums import energy_sums

LAT_SUMS = 11
ET_MAX = 0xFFFF


def random_list(r):
    count = r.choice([0, 1, 2, 4, 7, 12, 12])
    jets = []
    for _ in range(count):
        sat = r.random() < 0.05
        et = ET_MAX if sat else r.choice([r.randint(0, 200), r.randint(0, ET_MAX), ET_MAX])
        jets.append(Jet(1, int(sat), r.randint(0, ROW_LAST), r.randint(0, 71), et))
    jets.sort(key=Jet.key)
    out = jets + [EMPTY] * (12 - count)
    if r.random() < 0.2:
        # stale fields in empty entries must not count
        out = [j if j.valid else Jet(0, 0, r.randint(0, ROW_LAST), r.randint(0, 71), r.randint(0, ET_MAX)) for j in out]
    return out


def sums_settings(r, jets):
    """Thresholds on and next to the sums of this list, so every compare edge is hit."""
    s = Settings()
    s.ht_jet_threshold = r.choice([0, 0, r.randint(0, 3000), ET_MAX])
    lo, hi = sorted([r.randint(0, ROW_LAST), r.randint(0, ROW_LAST)])
    if r.random() < 0.2:
        lo, hi = r.choice([(ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST), (0, ROW_CENTRAL_FIRST - 1),
                           (ROW_CENTRAL_LAST + 1, ROW_LAST)])
    s.ht_eta_min, s.ht_eta_max = (0, ROW_LAST) if r.random() < 0.4 else (lo, hi)
    ref = energy_sums(jets, s)
    for n in range(4):
        s.ht_threshold[n] = max(0, min(ref.ht + r.choice([-1, 0, 1, 1000]), (1 << 20) - 1))
        s.mht2_threshold[n] = max(0, min(ref.mht2 + r.choice([-1, 0, 1, -(1 << 20)]), (1 << 41) - 1))
    return s


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.fail = Failures(dut._log)
        self.expected = {}
        self.checked = 0
        self.banks = [Settings(), Settings()]
        self.watcher = cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.sums_valid_o)
            await ReadOnly()
            cycle = cycle_now()
            self.observe(cycle)
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if resolved(dut.sums_valid_o):
                self.observe(cycle + 1)

    def observe(self, cycle):
        dut = self.dut
        want = self.expected.pop(cycle, None)
        if not self.fail.check(want is not None, f"cycle {cycle}: sums_valid_o without a list {LAT_SUMS} clocks before"):
            return
        tag, jets, ref = want
        got = unpack_sums(resolved(dut.sums_o))
        self.fail.check(unpack_tag(resolved(dut.sums_tag_o)) == unpack_tag(tag), f"cycle {cycle}: tag")
        self.fail.check(got == ref, f"cycle {cycle}: {got}, model {ref} for {[j for j in jets if j.valid]}")
        self.checked += 1

    async def send(self, jets, bank, r):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), bank)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(jets)
        self.expected[cycle_now() + LAT_SUMS] = (tag, jets, energy_sums(jets, self.banks[bank]))
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        dut.list_i.value = pack_jet_list(random_list(r))

    async def finish(self):
        await skip(self.dut, LAT_SUMS + 2)
        self.watcher.cancel()
        for cycle in sorted(self.expected):
            self.fail.check(False, f"cycle {cycle}: no sums_valid_o")
        self.dut._log.info(f"{self.checked} sums checked")
        self.fail.done()


async def setup(dut):
    dut.settings_i.value = pack_unit_banks("sums_settings_t", Settings(), Settings())
    dut.list_valid_i.value = 0
    dut.list_tag_i.value = 0
    dut.list_i.value = 0
    await start(dut)
    return Bench(dut)


@cocotb.test()
async def directed_sums(dut):
    """Twelve full-scale jets, one jet per phi, opposite jets, eta and ET cuts at their edges, jets in
    forward rows under eta cuts at the forward and central edges."""
    bench = await setup(dut)
    r = rng()
    lists = [[Jet(1, 1, k, 0, ET_MAX) for k in range(12)],
             [Jet(1, 0, 10, 0, 1000), Jet(1, 0, 10, 36, 1000)] + [EMPTY] * 10,
             [EMPTY] * 12]
    lists += [[Jet(1, 0, 30, phi, 777)] + [EMPTY] * 11 for phi in range(72)]
    edge = Settings()
    edge.ht_jet_threshold, edge.ht_eta_min, edge.ht_eta_max = 500, 10, 20
    edge_list = [Jet(1, 0, 10, 3, 500), Jet(1, 0, 20, 9, 501), Jet(1, 0, 9, 15, 9000),
                 Jet(1, 0, 21, 27, 8000), Jet(1, 0, 15, 40, 499)] + [EMPTY] * 7
    bench.banks = [Settings(), edge]
    dut.settings_i.value = pack_unit_banks("sums_settings_t", *bench.banks)
    for jets in lists:
        await bench.send(jets, 0, r)
        await skip(dut, 79)
    await bench.send(edge_list, 1, r)
    await skip(dut, 79)

    # forward rows and the central edges under the eta cuts
    rows = [0, 1, ROW_CENTRAL_FIRST - 1, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, ROW_CENTRAL_LAST + 1, ROW_LAST - 1,
            ROW_LAST]
    forward_list = sorted((Jet(1, 0, row, (11 * k) % 72, 3000 - 100 * k) for k, row in enumerate(rows)),
                          key=Jet.key) + [EMPTY] * (12 - len(rows))
    for lo, hi in ((0, ROW_LAST), (ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST), (0, ROW_CENTRAL_FIRST - 1),
                   (ROW_CENTRAL_LAST + 1, ROW_LAST), (ROW_LAST, ROW_LAST), (1, ROW_LAST - 1)):
        cut = Settings()
        cut.ht_eta_min, cut.ht_eta_max = lo, hi
        bench.banks = [cut, Settings()]
        dut.settings_i.value = pack_unit_banks("sums_settings_t", *bench.banks)
        await bench.send(forward_list, 0, r)
        await skip(dut, 79)
    await bench.finish()


@cocotb.test()
async def random_lists(dut):
    """Random lists and thresholds in both banks, one event each."""
    bench = await setup(dut)
    r = rng()
    for _ in range(3000 if long_run() else 600):
        jets = random_list(r)
        bank = r.randint(0, 1)
        bench.banks[bank] = sums_settings(r, jets)
        dut.settings_i.value = pack_unit_banks("sums_settings_t", *bench.banks)
        await bench.send(jets, bank, r)
        await skip(dut, 12)
    await bench.finish()


@cocotb.test()
async def lists_on_any_clock(dut):
    """Lists 1 to 12 clocks apart with fixed banks; every event keeps its own tag."""
    bench = await setup(dut)
    r = rng()
    bench.banks = [sums_settings(r, random_list(r)), sums_settings(r, random_list(r))]
    dut.settings_i.value = pack_unit_banks("sums_settings_t", *bench.banks)
    for _ in range(400):
        await bench.send(random_list(r), r.randint(0, 1), r)
        gap = r.randint(0, 11)
        if gap:
            await skip(dut, gap)
    await bench.finish()


@cocotb.test()
async def reset_mid_event(dut):
    """Lists in the pipeline at a reset give no sums, and lists after the release are exact."""
    bench = await setup(dut)
    r = rng()
    # the reset starts 2 clocks after the delay, ahead of the sums of the list
    for delay in (0, 4, 8):
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 1
        dut.list_i.value = pack_jet_list(random_list(r))
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        await skip(dut, delay)
        await reset(dut, 2)
        await skip(dut, LAT_SUMS + 4)
    bench.fail.check(bench.checked == 0 and not bench.expected, "sums from lists cut by a reset")
    for _ in range(20):
        jets = random_list(r)
        bench.banks[0] = sums_settings(r, jets)
        dut.settings_i.value = pack_unit_banks("sums_settings_t", *bench.banks)
        await bench.send(jets, 0, r)
        await skip(dut, 12)
    await bench.finish()


@cocotb.test()
async def outputs_zero_after_reset(dut):
    """The sums and tag ports read zero from reset until the first pulse, also after a reset in traffic."""
    bench = await setup(dut)
    r = rng()

    async def check_zero(clocks, when):
        for _ in range(clocks):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            bench.fail.check(resolved(dut.sums_o) == 0, f"{when}: sums_o not zero")
            bench.fail.check(resolved(dut.sums_tag_o) == 0, f"{when}: sums_tag_o not zero")
        await RisingEdge(dut.clk_i)

    await check_zero(LAT_SUMS + 4, "after the first reset")
    bench.banks = [sums_settings(r, random_list(r)), sums_settings(r, random_list(r))]
    dut.settings_i.value = pack_unit_banks("sums_settings_t", *bench.banks)
    for _ in range(4):
        jets = [Jet(1, 0, 10 + k, 3 * k, 900 + k) for k in range(12)]
        await bench.send(jets, 0, r)
        await skip(dut, 12)
    await bench.finish()
    await reset(dut, 2)
    await check_zero(LAT_SUMS + 4, "after a reset in traffic")
    bench.fail.done()

