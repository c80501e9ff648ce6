import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_jet_list, pack_tag, unpack_tag,
                    pack_sums, pack_masses, pack_trijets, pack_cond_event, Settings, pack_unit_banks, Jet, EMPTY,
                    Failures, long_run, ROW_LAST, DETA_MAX, N_TOWERS)
from vymodel.menu import Menu, jet_counts, cond_counts
from vymodel.trijet import Trijets
from vymodel.sums import Sums
from vymodel.mass import Masses
from vymodel import clusters
from vymodel.clusters import Candidate
from vytb import svpack

PKG = svpack.package()
EVENT_CLKS = 81
LAT_LIST_TO_MASS = 11
LAT_MENU = 1
ET_MAX = 0xFFFF
QFLAGS_USED = 0x1FF
# The candidate lists pulse at most this many clocks before the jet list of their event
# (phases 157 and 168 on the top level).
CAND_LEAD = PKG.params["PHASE_LIST"] - PKG.params["PHASE_CLUS_LIST"]
CLUS_ET_FULL = PKG.params["CLUS_ET_FULL"]
N_LIST = PKG.params["N_CLUS"]
KINDS = ("eg", "tau")
N_TRIPLETS = PKG.params["N_TRIPLETS"]
N_TRIJET_WINDOWS = PKG.params["N_TRIJET_WINDOWS"]
N_JET_MHT = PKG.params["N_JET_MHT_CONDS"]
DPHI_MAX = 36
TRIJET_MIN_MAX = (1 << PKG.params["TRIJET_COUNT_W"]) - 1
SETTINGS_T = "menu_settings_t"
BANK_W = svpack.unit_settings(SETTINGS_T).width


def bank_value(settings):
    """Bits of one bank of the settings port."""
    return pack_unit_banks(SETTINGS_T, settings, Settings()) & ((1 << BANK_W) - 1)


def random_list(r):
    count = r.choice([0, 1, 2, 3, 4, 6, 9, 12])
    jets = sorted((Jet(1, 0, r.randint(0, ROW_LAST), r.randint(0, 71), r.choice([r.randint(0, 300), r.randint(0, ET_MAX)]))
                   for _ in range(count)), key=Jet.key)
    return jets + [EMPTY] * (12 - count)


def random_dphi(r):
    return r.choice([0, 1, DPHI_MAX - 1, DPHI_MAX, r.randint(0, DPHI_MAX), r.randint(0, DPHI_MAX)])


def random_trijets(r):
    out = Trijets()
    out.codes = [r.choice([0, (1 << 24) - 1, r.getrandbits(24)]) for _ in range(N_TRIPLETS)]
    out.win_count = [r.choice([0, 0, 1, 2, r.randint(0, N_TRIPLETS), N_TRIPLETS]) for _ in range(N_TRIJET_WINDOWS)]
    out.max_code = max(out.codes)
    return out


def random_results(r):
    """Sums, masses and trijets of an event. The MHT direction and jet angles are random, since the menu takes
    them as given."""
    sums = Sums(ht=r.getrandbits(20), mht_x=0, mht_y=0, mht2=r.getrandbits(41),
                ht_pass=r.getrandbits(4), mht_pass=r.getrandbits(4), mht_phi=r.randint(0, 71),
                dphi_mht=[random_dphi(r) for _ in range(12)])
    masses = Masses()
    masses.win_count = [r.choice([0, 0, 1, 2, 5, r.randint(0, 66), 66]) for _ in range(8)]
    masses.code = [r.getrandbits(24) for _ in range(66)]
    masses.deta = [r.choice([r.randint(0, DETA_MAX), DETA_MAX]) for _ in range(66)]
    masses.max_code = max(masses.code)
    return sums, masses


def random_menu(r, jets=None):
    s = Settings()
    for c in s.jet_cond:
        c.et = r.choice([0, r.randint(0, 400), r.randint(0, ET_MAX)])
        lo, hi = sorted([r.randint(0, ROW_LAST), r.randint(0, ROW_LAST)])
        c.eta_min, c.eta_max = (0, ROW_LAST) if r.random() < 0.5 else (lo, hi)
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
        self.bank_values = [bank_value(s) for s in self.banks]
        self.expected = {}
        self.checked = 0
        self.fired = [0] * 32
        self.results = []
        self.watcher = cocotb.start_soon(self.monitor())

    def program(self, bank, settings, value=None):
        """Settings of one bank from this clock on; value is its packed form when the caller has it."""
        self.banks[bank] = settings
        self.bank_values[bank] = bank_value(settings) if value is None else value
        self.dut.settings_i.value = (self.bank_values[1] << BANK_W) | self.bank_values[0]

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

    async def event(self, jets, sums, masses, flags, bank=None, eg=None, tau=None, leads=None, trijets=None,
                    between=None):
        """One event. eg and tau are candidate lists (Candidate or None entries), and leads gives the
        clocks by which each list pulse comes before the jet list (CAND_LEAD by default). Without
        candidate ports only an event with no candidate lists can be driven. trijets (codes and window
        counts) comes with the masses, random when not given. between(offset, bank) is called in every
        clock from the jet list (offset 0) to the masses (offset 11), before the masses are driven.
        The prescale ratios are those of the event's bank in the clock of the jet list."""
        dut = self.dut
        r = self.r
        trijets = trijets if trijets is not None else random_trijets(r)
        bank = r.randint(0, 1) if bank is None else bank
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), bank)
        lists = {"eg": eg, "tau": tau}
        if not has_candidate_ports(dut):
            if any(v is not None for v in lists.values()):
                raise AssertionError("vy_menu has no candidate list inputs (eg_valid_i, eg_list_i, ...)")
            drive = {}
        else:
            drive = {k: v if v is not None else [None] * N_LIST for k, v in lists.items()}
        leads = dict(leads or {})
        for kind in drive:
            leads.setdefault(kind, CAND_LEAD)
            assert 0 <= leads[kind] <= CAND_LEAD
        dut.cond_event_i.value = pack_cond_event(tag, flags, r.getrandbits(36), r.randint(0, N_TOWERS))
        for clock in range(CAND_LEAD + 1):
            for kind, entries in drive.items():
                now = clock == CAND_LEAD - leads[kind]
                getattr(dut, f"{kind}_valid_i").value = int(now)
                if now:
                    getattr(dut, f"{kind}_tag_i").value = tag
                    getattr(dut, f"{kind}_list_i").value = clusters.list_value(entries)
            await RisingEdge(dut.clk_i)
        for kind in drive:
            getattr(dut, f"{kind}_valid_i").value = 0
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(jets)
        if between is not None:
            between(0, bank)
        ratios = [item.prescale for item in self.banks[bank].item]
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        if between is None:
            await skip(dut, LAT_LIST_TO_MASS - 1)
        else:
            for offset in range(1, LAT_LIST_TO_MASS + 1):
                if offset > 1:
                    await RisingEdge(dut.clk_i)
                between(offset, bank)
        settings = self.banks[bank]
        if ratios != [item.prescale for item in settings.item]:
            settings = settings.copy()
            for item, ratio in zip(settings.item, ratios):
                item.prescale = ratio
        dut.sums_valid_i.value = 1
        dut.sums_tag_i.value = tag
        dut.sums_i.value = pack_sums(sums)
        dut.masses_valid_i.value = 1
        dut.masses_tag_i.value = tag
        dut.masses_i.value = pack_masses(masses)
        dut.trijets_valid_i.value = 1
        dut.trijets_tag_i.value = tag
        dut.trijets_i.value = pack_trijets(trijets.codes, trijets.win_count)
        result = self.model.event(jets, sums, masses, flags, settings, eg_list=drive.get("eg"),
                                  tau_list=drive.get("tau"), trijets=trijets)
        self.fail.check(result.jet_mht_counts == rule_jet_mht_counts(jets, sums.dphi_mht, settings),
                        f"test: model jet-MHT counts {result.jet_mht_counts}, rule "
                        f"{rule_jet_mht_counts(jets, sums.dphi_mht, settings)}")
        self.expected[cycle_now() + LAT_MENU] = (tag, result.fired, result.true, self.checked + len(self.expected))
        self.results.append(result)
        await RisingEdge(dut.clk_i)
        dut.sums_valid_i.value = 0
        dut.masses_valid_i.value = 0
        dut.trijets_valid_i.value = 0
        await skip(dut, EVENT_CLKS - LAT_LIST_TO_MASS - 2 - CAND_LEAD)
        return result

    async def finish(self):
        await skip(self.dut, LAT_MENU + 2)
        self.watcher.cancel()
        for cycle in sorted(self.expected):
            self.fail.check(False, f"cycle {cycle}: no menu_valid_o")
        self.dut._log.info(f"{self.checked} menu results checked")
        self.fail.done()


CANDIDATE_PORTS = [f"{kind}_{what}_i" for kind in KINDS for what in ("valid", "tag", "list")]


def rule_jet_mht_counts(jets, dphi_mht, settings):
    """Jet-MHT counts as the conditions are specified, for a check of the model."""
    out = []
    for c in settings.jet_mht_cond:
        looked = range(min(c.lead, 12))
        out.append(sum(1 for j in looked if jets[j].valid and jets[j].et >= c.et
                       and c.eta_min <= jets[j].row <= c.eta_max and c.dphi_low <= dphi_mht[j] <= c.dphi_high))
    return out


def has_candidate_ports(dut):
    return all(hasattr(dut, name) for name in CANDIDATE_PORTS)


async def setup(dut, candidates=False):
    """Reset and bench; a test that drives candidate lists needs the candidate ports and fails without them."""
    dut.settings_i.value = pack_unit_banks("menu_settings_t", Settings(), Settings())
    names = ["list_valid_i", "list_tag_i", "list_i", "sums_valid_i", "sums_tag_i", "sums_i",
             "masses_valid_i", "masses_tag_i", "masses_i", "cond_event_i", "trijets_valid_i", "trijets_tag_i",
             "trijets_i"]
    if candidates or has_candidate_ports(dut):
        names += CANDIDATE_PORTS
    for name in names:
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


# ELECTRON, PHOTON AND TAU TERMS
def random_candidate(r, row=None):
    sat = r.random() < 0.05
    et = CLUS_ET_FULL if sat else r.choice([r.randint(1, 60), r.randint(1, 2046), r.randint(1, 9207),
                                             r.randint(1, CLUS_ET_FULL)])
    return Candidate(r.randint(0, ROW_LAST) if row is None else row, r.randint(0, 71), et, int(sat), r.randint(0, 1))


def random_candidates(r, count=None):
    """A list of 12 as the sorter gives it: valid entries in list order, empty entries after them."""
    count = r.choice([0, 1, 2, 3, 5, 8, 11, 12, 12]) if count is None else count
    return clusters.candidate_list([random_candidate(r) for _ in range(count)])


def edge_condition(r, cond, entries):
    """A condition on the edge of one listed candidate: ET at its field or one above it, row range
    starting or ending on its row or one past it, and the isolation bit either way."""
    listed = [c for c in entries if c is not None]
    if not listed:
        cond.et = r.choice([0, 1, CLUS_ET_FULL])
        cond.eta_min, cond.eta_max, cond.iso = 0, ROW_LAST, r.randint(0, 1)
        return
    ref = r.choice(listed)
    cond.et = min(ref.et + r.choice([0, 0, 1]), CLUS_ET_FULL) if r.random() < 0.8 else r.choice([0, CLUS_ET_FULL])
    edge = r.choice(["min", "max", "both", "out_low", "out_high", "full"])
    cond.eta_min, cond.eta_max = {
        "min": (ref.row, ROW_LAST), "max": (0, ref.row), "both": (ref.row, ref.row),
        "out_low": (ref.row + 1, ROW_LAST) if ref.row < ROW_LAST else (ROW_LAST, ROW_LAST - 1),
        "out_high": (0, max(ref.row - 1, 0)),
        "full": (0, ROW_LAST)}[edge]
    cond.iso = r.randint(0, 1)


def cluster_item(r, item, kind, counts, only):
    """Enable the term of one kind on an item with its minimum at, below or above the count."""
    sel = r.randint(0, 7)
    minimum = max(0, min(15, counts[sel] + r.choice([-1, 0, 0, 1])))
    if r.random() < 0.1:
        minimum = r.choice([0, 1, 12, 13, 15])
    setattr(item, f"use_{kind}", 1)
    setattr(item, f"{kind}_sel", sel)
    setattr(item, f"{kind}_min", minimum)
    if only:
        item.use_jet = item.use_ht = item.use_mht = item.use_mass = item.use_veto = 0


def edge_settings(r, eg, tau, base=None):
    """Conditions on the edges of the lists and items on the edges of the counts."""
    s = base.copy() if base is not None else Settings()
    for kind, entries in (("eg", eg), ("tau", tau)):
        for cond in getattr(s, f"{kind}_cond"):
            edge_condition(r, cond, entries)
    eg_counts = cond_counts(eg, s.eg_cond)
    tau_counts = cond_counts(tau, s.tau_cond)
    for i, item in enumerate(s.item):
        shape = i % 4
        if shape == 0:
            cluster_item(r, item, "eg", eg_counts, only=base is None)
        elif shape == 1:
            cluster_item(r, item, "tau", tau_counts, only=base is None)
        elif shape == 2:
            cluster_item(r, item, "eg", eg_counts, only=base is None)
            cluster_item(r, item, "tau", tau_counts, only=False)
        elif base is None:
            item.use_eg = item.use_tau = 0
            item.use_veto, item.veto_mask = 1, 0
        else:
            item.use_eg = item.use_tau = 0
            if r.random() < 0.5:
                cluster_item(r, item, "eg", eg_counts, only=False)
            if r.random() < 0.5:
                cluster_item(r, item, "tau", tau_counts, only=False)
    return s


class Outcomes:
    """How often each cluster-term item came out true and false, so a test shows it met both."""

    def __init__(self):
        self.true = self.false = 0

    def add(self, result, mask):
        self.true += bin(result.true & mask).count("1")
        self.false += bin(~result.true & mask).count("1")


@cocotb.test()
async def candidate_conditions_at_edges(dut):
    """e/gamma and tau conditions at the ET threshold and one below, at the row range edges, with and
    without the isolation bit; items with only a cluster term, minimum at, below and above the count."""
    bench = await setup(dut, candidates=True)
    r = rng()
    outcomes = Outcomes()
    for k in range(300 if long_run() else 120):
        eg, tau = random_candidates(r), random_candidates(r)
        bank = k % 2
        s = edge_settings(r, eg, tau)
        bench.program(bank, s)
        result = await bench.event([EMPTY] * 12, Sums(), Masses(), 0, bank, eg=eg, tau=tau)
        outcomes.add(result, 0x77777777)
    await bench.finish()
    dut._log.info(f"cluster-term items true {outcomes.true} times, false {outcomes.false} times")
    bench.fail.check(outcomes.true > 100 and outcomes.false > 100, "edges not met both ways")
    bench.fail.done()


@cocotb.test()
async def candidate_minimum_counts(dut):
    """Lists of 0, 1, 11 and 12 candidates against minimum counts 0, 1, 12 and 13 of both kinds."""
    bench = await setup(dut, candidates=True)
    r = rng()
    s = Settings()
    # condition 0 takes every valid candidate, 1 only isolated ones, 2 none
    for conds in (s.eg_cond, s.tau_cond):
        conds[0].et, conds[0].eta_min, conds[0].eta_max, conds[0].iso = 0, 0, ROW_LAST, 0
        conds[1].et, conds[1].eta_min, conds[1].eta_max, conds[1].iso = 1, 0, ROW_LAST, 1
        conds[2].et, conds[2].eta_min, conds[2].eta_max = CLUS_ET_FULL, ROW_LAST, 0
    minima = [0, 1, 12, 13]
    for i, item in enumerate(s.item):
        kind = "eg" if i < 16 else "tau"
        setattr(item, f"use_{kind}", 1)
        setattr(item, f"{kind}_sel", (i // 4) % 4 if (i // 4) % 4 < 3 else 0)
        setattr(item, f"{kind}_min", minima[i % 4])
    bench.program(0, s)
    bench.program(1, s)
    for count in (0, 1, 11, 12, 12, 0, 12, 1):
        for iso in (0, 1, None):
            cands = [random_candidate(r) for _ in range(count)]
            if iso is not None:
                cands = [Candidate(c.row, c.phi, c.et, c.sat, iso) for c in cands]
            eg = clusters.candidate_list(cands)
            tau = random_candidates(r, r.choice([0, 1, 11, 12]))
            result = await bench.event([EMPTY] * 12, Sums(), Masses(), 0, r.randint(0, 1), eg=eg, tau=tau)
            bench.fail.check(result.eg_counts[0] == count, "test: count")
    await bench.finish()


@cocotb.test()
async def cluster_terms_combined(dut):
    """Cluster terms together with jet, HT, MHT, mass and veto terms, random menus in both banks."""
    bench = await setup(dut, candidates=True)
    r = rng()
    outcomes = Outcomes()
    for k in range(1500 if long_run() else 400):
        jets = random_list(r)
        sums, masses = random_results(r)
        eg, tau = random_candidates(r), random_candidates(r)
        bank = r.randint(0, 1)
        if k % 5 == 0:
            bench.program(bank, edge_settings(r, eg, tau, base=random_menu(r, jets)))
        leads = {kind: r.choice([CAND_LEAD, CAND_LEAD, r.randint(0, CAND_LEAD)]) for kind in KINDS}
        result = await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, bank, eg=eg, tau=tau,
                                   leads=leads)
        mask = sum(1 << i for i, item in enumerate(bench.banks[bank].item) if item.use_eg or item.use_tau)
        outcomes.add(result, mask)
    await bench.finish()
    dut._log.info(f"items with a cluster term true {outcomes.true} times, false {outcomes.false} times")
    bench.fail.check(outcomes.true > 100 and outcomes.false > 100, "combined terms not met both ways")
    bench.fail.done()


@cocotb.test()
async def candidate_lists_before_jet_list(dut):
    """Each list pulse from 0 to CAND_LEAD clocks before the jet list; lists alternate between events,
    so a menu that takes the lists of another event fires wrongly."""
    bench = await setup(dut, candidates=True)
    r = rng()
    s = Settings()
    for conds in (s.eg_cond, s.tau_cond):
        conds[0].et = 500
    s.item[0].use_eg, s.item[0].eg_sel, s.item[0].eg_min = 1, 0, 1
    s.item[1].use_tau, s.item[1].tau_sel, s.item[1].tau_min = 1, 0, 1
    s.item[2].use_eg, s.item[2].eg_min = 1, 0  # always true
    s.item[3].use_eg, s.item[3].eg_sel, s.item[3].eg_min = 1, 0, 12
    s.item[3].use_tau, s.item[3].tau_sel, s.item[3].tau_min = 1, 0, 12
    bench.program(0, s)
    bench.program(1, s)
    full = clusters.candidate_list([Candidate(r.randint(0, ROW_LAST), r.randint(0, 71), 1000 + n, 0, 1)
                                    for n in range(12)])
    low = clusters.candidate_list([Candidate(3, 3, 499, 0, 1)])
    none = [None] * N_LIST
    fired = []
    for lead in range(CAND_LEAD + 1):
        for eg, tau in ((full, none), (none, full), (low, full), (full, low), (full, full), (none, none)):
            leads = {"eg": lead, "tau": CAND_LEAD - lead}
            result = await bench.event([EMPTY] * 12, Sums(), Masses(), 0, r.randint(0, 1), eg=eg, tau=tau,
                                       leads=leads)
            fired.append(result.fired & 0xF)
    await bench.finish()
    bench.fail.check(len(set(fired)) >= 4, f"test: model outcomes {sorted(set(fired))}")
    bench.fail.done()


# TRIJET AND JET-MHT TERMS
LEADS = (0, 1, 4, 12, 15)


def full_list(r, count=None):
    """A sorted list, often full, so that LEAD decides which entries count."""
    count = r.choice([12, 12, 12, 11, 8, 5, 4, 1, 0]) if count is None else count
    jets = sorted((Jet(1, 0, r.randint(0, ROW_LAST), r.randint(0, 71),
                       r.choice([r.randint(0, 300), r.randint(0, ET_MAX)])) for _ in range(count)), key=Jet.key)
    return jets + [EMPTY] * (12 - count)


def topo_sums(r, mht_pass=None):
    sums, _ = random_results(r)
    if mht_pass is not None:
        sums.mht_pass = mht_pass
    return sums


def edge_jet_mht_cond(r, cond, jets, dphi, lead=None):
    """A condition on the edges of one listed jet: ET at, above or below its own, a row range and a dPhi range
    starting or ending on its value or one past it."""
    cond.lead = r.choice(LEADS) if lead is None else lead
    cond.mht_sel = r.randint(0, 3)
    listed = [n for n in range(12) if jets[n].valid]
    if not listed:
        cond.et, cond.eta_min, cond.eta_max = r.choice([0, 1]), 0, ROW_LAST
        cond.dphi_low, cond.dphi_high = 0, DPHI_MAX
        return
    n = r.choice(listed)
    ref, d = jets[n], dphi[n]
    cond.et = min(max(ref.et + r.choice([-1, 0, 0, 1]), 0), ET_MAX) if r.random() < 0.7 else r.choice([0, ET_MAX])
    cond.eta_min, cond.eta_max = r.choice([
        (ref.row, ROW_LAST), (0, ref.row), (ref.row, ref.row), (min(ref.row + 1, ROW_LAST), ROW_LAST),
        (0, max(ref.row - 1, 0)), (0, ROW_LAST), (0, ROW_LAST)])
    cond.dphi_low, cond.dphi_high = r.choice([
        (d, DPHI_MAX), (0, d), (d, d), (min(d + 1, DPHI_MAX), DPHI_MAX), (0, max(d - 1, 0)), (0, DPHI_MAX),
        (d + 1, d), (0, 4), (5, DPHI_MAX)])


def jet_mht_item(r, item, counts, only, at_most=None, sel=None):
    """Enable the jet-MHT term of an item with N at, below or above the count of its condition."""
    sel = r.randint(0, N_JET_MHT - 1) if sel is None else sel
    at_most = r.randint(0, 1) if at_most is None else at_most
    n = max(0, min(15, counts[sel] + r.choice([-1, 0, 0, 1])))
    if r.random() < 0.15:
        n = r.choice([0, 1, 12, 13, 15])
    item.use_jet_mht, item.jet_mht_sel, item.jet_mht_at_most, item.jet_mht_count = 1, sel, at_most, n
    if only:
        item.use_jet = item.use_ht = item.use_mht = item.use_mass = item.use_veto = 0


def trijet_item(r, item, trijets, only, sel=None):
    """Enable the trijet term of an item with its minimum at, one above or one below the window count."""
    sel = r.randint(0, N_TRIJET_WINDOWS - 1) if sel is None else sel
    count = trijets.win_count[sel]
    minimum = max(0, min(TRIJET_MIN_MAX, count + r.choice([-1, 0, 0, 1, 1])))
    if r.random() < 0.1:
        minimum = r.choice([0, 1, N_TRIPLETS, N_TRIPLETS + 1, TRIJET_MIN_MAX])
    item.use_trijet, item.trijet_sel, item.trijet_min = 1, sel, minimum
    if only:
        item.use_jet = item.use_ht = item.use_mht = item.use_mass = item.use_veto = 0


@cocotb.test()
async def jet_mht_lead_and_modes(dut):
    """Jet-MHT conditions with LEAD 0, 1, 4, 12 and 15 on full lists, each item with the jet-MHT term alone in
    the at-least and at-most modes, N at, below and above the count."""
    bench = await setup(dut)
    r = rng()
    outcomes = {0: Outcomes(), 1: Outcomes()}
    leads_seen = set()
    for k in range(200 if long_run() else 80):
        jets = full_list(r)
        sums = topo_sums(r, mht_pass=0xF if k % 4 else None)
        s = Settings()
        for c, cond in enumerate(s.jet_mht_cond):
            edge_jet_mht_cond(r, cond, jets, sums.dphi_mht, lead=LEADS[(k + c) % len(LEADS)])
            leads_seen.add(cond.lead)
            if r.random() < 0.5:
                cond.et, cond.eta_min, cond.eta_max, cond.dphi_low, cond.dphi_high = 0, 0, ROW_LAST, 0, DPHI_MAX
        counts = rule_jet_mht_counts(jets, sums.dphi_mht, s)
        for i, item in enumerate(s.item):
            jet_mht_item(r, item, counts, only=True, at_most=i % 2, sel=(i // 2) % N_JET_MHT)
        bank = k % 2
        bench.program(bank, s)
        _, masses = random_results(r)
        result = await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, bank)
        outcomes[0].add(result, 0x55555555)
        outcomes[1].add(result, 0xAAAAAAAA)
    await bench.finish()
    for mode, o in outcomes.items():
        dut._log.info(f"mode {'at most' if mode else 'at least'}: items true {o.true} times, false {o.false} times")
        bench.fail.check(o.true > 100 and o.false > 100, f"test: mode {mode} not met both ways")
    bench.fail.check(leads_seen == set(LEADS), f"test: leads {sorted(leads_seen)}")
    bench.fail.done()


@cocotb.test()
async def jet_mht_needs_mht_threshold(dut):
    """A jet-MHT term is false in both modes when the event fails the MHT threshold its condition names,
    although the count alone passes, and true when it passes."""
    bench = await setup(dut)
    r = rng()
    s = Settings()
    for c, cond in enumerate(s.jet_mht_cond):
        cond.mht_sel = (c + 1) % 4
    # count alone always passes: at least 0, at most 12, at least and at most the list length
    shapes = [(0, 0), (1, 12), (0, 0), (1, 0)]
    for i, item in enumerate(s.item):
        item.use_jet_mht, item.jet_mht_sel = 1, i % N_JET_MHT
        item.jet_mht_at_most, item.jet_mht_count = shapes[(i // N_JET_MHT) % 4]
    bench.program(0, s)
    bench.program(1, s)
    for k in range(64):
        count = r.choice([0, 1, 5, 12])
        jets = full_list(r, count)
        for i, item in enumerate(s.item):
            if (i // N_JET_MHT) % 4 >= 2:
                item.jet_mht_count = count
        bank = k % 2
        bench.program(bank, s)
        mht_pass = [0, 1, 2, 4, 8, 0xF, 0xE, r.getrandbits(4)][k % 8]
        sums = topo_sums(r, mht_pass)
        _, masses = random_results(r)
        result = await bench.event(jets, sums, masses, 0, bank)
        want = sum(1 << i for i, item in enumerate(s.item)
                   if (mht_pass >> s.jet_mht_cond[item.jet_mht_sel].mht_sel) & 1)
        bench.fail.check(result.true == want, f"test: model items {result.true:08x}, MHT bits give {want:08x} "
                                              f"(pass {mht_pass:x}, count {count})")
    await bench.finish()


@cocotb.test()
async def jet_mht_condition_edges(dut):
    """Jet-MHT conditions at their dPhi range edges (0 and 36 included), row range and ET edges, with the
    other conditions and both modes at random."""
    bench = await setup(dut)
    r = rng()
    outcomes = Outcomes()
    dphi_edges = set()
    for k in range(250 if long_run() else 100):
        jets = full_list(r)
        sums = topo_sums(r, mht_pass=0xF if k % 3 else None)
        s = Settings()
        for cond in s.jet_mht_cond:
            edge_jet_mht_cond(r, cond, jets, sums.dphi_mht)
            dphi_edges.update({cond.dphi_low, cond.dphi_high})
        counts = rule_jet_mht_counts(jets, sums.dphi_mht, s)
        for item in s.item:
            jet_mht_item(r, item, counts, only=True)
        bank = r.randint(0, 1)
        bench.program(bank, s)
        _, masses = random_results(r)
        result = await bench.event(jets, sums, masses, 0, bank)
        outcomes.add(result, 0xFFFFFFFF)
    await bench.finish()
    dut._log.info(f"jet-MHT items true {outcomes.true} times, false {outcomes.false} times")
    bench.fail.check(outcomes.true > 200 and outcomes.false > 200, "test: edges not met both ways")
    bench.fail.check({0, DPHI_MAX} <= dphi_edges, f"test: dPhi edges {sorted(dphi_edges)}")
    bench.fail.done()


@cocotb.test()
async def trijet_term_minimum(dut):
    """Trijet term alone with its minimum at the window count and one above it, counts 0 and 20, minimum 0,
    21 and 31, in both banks."""
    bench = await setup(dut)
    r = rng()
    outcomes = Outcomes()
    for k in range(120):
        trijets = random_trijets(r)
        if k % 5 == 0:
            trijets.win_count = [0, N_TRIPLETS, r.randint(0, N_TRIPLETS), 1]
        s = Settings()
        for i, item in enumerate(s.item):
            trijet_item(r, item, trijets, only=True, sel=i % N_TRIJET_WINDOWS)
        bank = k % 2
        bench.program(bank, s)
        sums, masses = random_results(r)
        result = await bench.event(random_list(r), sums, masses, 0, bank, trijets=trijets)
        want = sum(1 << i for i, item in enumerate(s.item) if trijets.win_count[item.trijet_sel] >= item.trijet_min)
        bench.fail.check(result.true == want, f"test: model items {result.true:08x}, counts give {want:08x}")
        outcomes.add(result, 0xFFFFFFFF)
    await bench.finish()
    bench.fail.check(outcomes.true > 200 and outcomes.false > 200, "test: minimum not met both ways")
    bench.fail.done()


@cocotb.test()
async def topology_terms_combined(dut):
    """Trijet and jet-MHT terms alone, together and with every older term, cluster terms included, random
    menus in both banks."""
    bench = await setup(dut, candidates=True)
    r = rng()
    outcomes = Outcomes()
    for k in range(1500 if long_run() else 300):
        jets = full_list(r) if r.random() < 0.5 else random_list(r)
        sums, masses = random_results(r)
        trijets = random_trijets(r)
        eg, tau = random_candidates(r), random_candidates(r)
        bank = r.randint(0, 1)
        if k % 5 == 0:
            s = edge_settings(r, eg, tau, base=random_menu(r, jets))
            for cond in s.jet_mht_cond:
                edge_jet_mht_cond(r, cond, jets, sums.dphi_mht)
            counts = rule_jet_mht_counts(jets, sums.dphi_mht, s)
            for i, item in enumerate(s.item):
                shape = i % 4
                if shape in (0, 2):
                    trijet_item(r, item, trijets, only=False)
                if shape in (1, 2):
                    jet_mht_item(r, item, counts, only=False)
                if shape == 3 and r.random() < 0.5:
                    trijet_item(r, item, trijets, only=True)
                    jet_mht_item(r, item, counts, only=False)
                    item.use_eg = item.use_tau = 0
            bench.program(bank, s)
        result = await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, bank, eg=eg, tau=tau,
                                   trijets=trijets)
        mask = sum(1 << i for i, item in enumerate(bench.banks[bank].item) if item.use_trijet or item.use_jet_mht)
        outcomes.add(result, mask)
    await bench.finish()
    dut._log.info(f"items with a trijet or jet-MHT term true {outcomes.true} times, false {outcomes.false} times")
    bench.fail.check(outcomes.true > 100 and outcomes.false > 100, "test: combined terms not met both ways")
    bench.fail.done()


# PRESCALE RATIOS AND MASK AROUND THE JET LIST
def ratio_menu(r):
    """A menu with most items always true, small and varied ratios and a sparse mask, so that a ratio or
    mask of the wrong bank changes the fired items within a few events."""
    s = random_menu(r)
    for item in s.item:
        if r.random() < 0.75:
            item.use_jet = item.use_ht = item.use_mht = item.use_mass = 0
            item.use_veto, item.veto_mask = 1, 0
        item.prescale = r.choice([0, 256, 257, 300, 384, 512, 640, 700, 1000, r.randint(256, 2048)])
    s.item_mask = r.choice([0, 1 << r.randint(0, 31), r.getrandbits(32) & r.getrandbits(32)])
    return s


class Passes:
    """How often true items passed their prescaler and how often they were held back."""

    def __init__(self):
        self.passed = self.held = 0

    def add(self, result):
        self.passed += bin(result.passed).count("1")
        self.held += bin(result.true & ~result.passed).count("1")


@cocotb.test()
async def ratio_commit_on_other_bank(dut):
    """Jet list and masses 11 clocks apart as in the chip, with the other bank rewritten in every clock
    from the list to the masses (ratios, mask and terms), as a commit may do; the next event usually
    takes the bank that was rewritten."""
    bench = await setup(dut)
    r = rng("ratio_commit")
    pool = [ratio_menu(r) for _ in range(16)]
    packed = [bank_value(s) for s in pool]

    def commit_other(offset, bank):
        chosen = r.randrange(len(pool))
        bench.program(1 - bank, pool[chosen], packed[chosen])

    bench.program(0, pool[0], packed[0])
    bench.program(1, pool[1], packed[1])
    passes = Passes()
    bank = 0
    for _ in range(800 if long_run() else 300):
        bank = 1 - bank if r.random() < 0.8 else bank
        jets = random_list(r)
        sums, masses = random_results(r)
        result = await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, bank, between=commit_other)
        passes.add(result)
    await bench.finish()
    dut._log.info(f"true items passed {passes.passed} times and were held back {passes.held} times")
    bench.fail.check(passes.passed > 1000 and passes.held > 1000, "test: prescalers not met both ways")
    bench.fail.done()


@cocotb.test()
async def own_bank_ratio_after_list(dut):
    """The event's own ratios rewritten in every clock after the jet list and its mask in every clock up
    to the masses: the ratios of the list clock and the mask of the masses clock count."""
    bench = await setup(dut)
    r = rng("own_ratio")
    base = [ratio_menu(r), ratio_menu(r)]
    bench.program(0, base[0])
    bench.program(1, base[1])
    passes = Passes()

    def rewrite_own(offset, bank):
        s = bench.banks[bank].copy()
        if offset > 0:
            for item in s.item:
                item.prescale = r.choice([0, 256, 300, 512, 1000, r.randint(256, 4096)])
        s.item_mask = r.choice([0, r.getrandbits(32), 1 << r.randint(0, 31)])
        bench.program(bank, s)

    for _ in range(300 if long_run() else 100):
        bank = r.randint(0, 1)
        jets = random_list(r)
        sums, masses = random_results(r)
        result = await bench.event(jets, sums, masses, flags_of(r) & QFLAGS_USED, bank, between=rewrite_own)
        passes.add(result)
    await bench.finish()
    dut._log.info(f"true items passed {passes.passed} times and were held back {passes.held} times")
    bench.fail.check(passes.passed > 300 and passes.held > 300, "test: prescalers not met both ways")
    bench.fail.done()


# EVENTS AT THE CLOSEST SPACING
LIST_SPACING_MIN = 11  # jet list to the next jet list
MASSES_SPACING_MIN = 2  # masses to the next masses


def spacing_schedule(r, count, first):
    """Clocks of the jet list and the masses of count events, from clock first on: lists 11 apart, each 1
    to 11 clocks ahead of its masses, and the next list at the earliest in the clock after the masses."""
    events = []
    list_at = first
    for _ in range(count):
        masses_at = list_at + r.choice([1, 1, 2, 5, 10, 10, 11, 11])
        events.append((list_at, masses_at))
        list_at = max(list_at + LIST_SPACING_MIN, masses_at + 1) + r.choice([0, 0, 0, 1, 4])
    for (list_a, masses_a), (list_b, masses_b) in zip(events, events[1:]):
        assert list_b - list_a >= LIST_SPACING_MIN and masses_b - masses_a >= MASSES_SPACING_MIN
        assert list_a < masses_a < list_b
    return events


def spacing_menu(r, jets, eg, tau):
    """Prescaler-heavy menus and random menus with candidate terms."""
    if r.random() < 0.5:
        return ratio_menu(r)
    return edge_settings(r, eg, tau, base=random_menu(r, jets))


async def drive_schedule(bench, r, schedule):
    """Drive the events of a schedule clock by clock, each with random lists and results, its candidate
    lists after the masses before it and no later than its jet list, and its conditioner word from the
    clock after the masses before it."""
    dut = bench.dut
    start_clock = cycle_now()
    actions = {}
    events = []
    previous_masses = None
    for list_at, masses_at in schedule:
        e = dict(jets=random_list(r), trijets=random_trijets(r), flags=flags_of(r) & QFLAGS_USED,
                 bank=r.randint(0, 1), eg=random_candidates(r), tau=random_candidates(r))
        e["sums"], e["masses"] = random_results(r)
        e["tag"] = pack_tag(r.getrandbits(12), r.getrandbits(16), e["bank"])
        room = CAND_LEAD if previous_masses is None else min(CAND_LEAD, list_at - previous_masses - 1)
        cond_at = list_at - room if previous_masses is None else previous_masses + 1
        actions.setdefault(cond_at, []).append(("cond", e))
        for kind in KINDS:
            actions.setdefault(list_at - r.randint(0, room), []).append((kind, e))
        actions.setdefault(list_at, []).append(("list", e))
        actions.setdefault(masses_at, []).append(("masses", e))
        events.append(e)
        previous_masses = masses_at
    assert min(actions) >= 0
    passes = Passes()
    for clock in range(max(actions) + 1):
        if clock > 0:
            await RisingEdge(dut.clk_i)
        for name in ("eg_valid_i", "tau_valid_i", "list_valid_i", "sums_valid_i", "masses_valid_i",
                     "trijets_valid_i"):
            getattr(dut, name).value = 0
        for what, e in actions.get(clock, []):
            if what == "cond":
                dut.cond_event_i.value = pack_cond_event(e["tag"], e["flags"], r.getrandbits(36),
                                                         r.randint(0, N_TOWERS))
            elif what in KINDS:
                getattr(dut, f"{what}_valid_i").value = 1
                getattr(dut, f"{what}_tag_i").value = e["tag"]
                getattr(dut, f"{what}_list_i").value = clusters.list_value(e[what])
            elif what == "list":
                dut.list_valid_i.value = 1
                dut.list_tag_i.value = e["tag"]
                dut.list_i.value = pack_jet_list(e["jets"])
            else:
                for port in ("sums", "masses", "trijets"):
                    getattr(dut, f"{port}_valid_i").value = 1
                    getattr(dut, f"{port}_tag_i").value = e["tag"]
                dut.sums_i.value = pack_sums(e["sums"])
                dut.masses_i.value = pack_masses(e["masses"])
                dut.trijets_i.value = pack_trijets(e["trijets"].codes, e["trijets"].win_count)
                result = bench.model.event(e["jets"], e["sums"], e["masses"], e["flags"], bench.banks[e["bank"]],
                                           eg_list=e["eg"], tau_list=e["tau"], trijets=e["trijets"])
                bench.expected[cycle_now() + LAT_MENU] = (e["tag"], result.fired, result.true,
                                                          bench.checked + len(bench.expected))
                passes.add(result)
    await RisingEdge(dut.clk_i)
    for name in ("eg_valid_i", "tau_valid_i", "list_valid_i", "sums_valid_i", "masses_valid_i",
                 "trijets_valid_i"):
        getattr(dut, name).value = 0
    dut._log.info(f"{len(events)} events in {cycle_now() - start_clock} clocks")
    return passes


@cocotb.test()
async def events_at_minimum_spacing(dut):
    """Jet lists 11 clocks apart, each 1 to 11 clocks ahead of its masses, the next list often in the
    clock after the masses before it, so that the list loads the ratios while the prescalers update and
    masses come 2 clocks apart; candidate lists between the masses before and the jet list, and
    prescaler-heavy and random menus in both banks."""
    bench = await setup(dut, candidates=True)
    r = rng("minimum_spacing")
    passed = held = tight = 0
    for _ in range(30 if long_run() else 10):
        jets = random_list(r)
        eg, tau = random_candidates(r), random_candidates(r)
        bench.program(0, spacing_menu(r, jets, eg, tau))
        bench.program(1, spacing_menu(r, jets, eg, tau))
        await RisingEdge(dut.clk_i)
        schedule = spacing_schedule(r, 60, CAND_LEAD + 1)
        tight += sum(1 for (_, masses_at), (list_at, _) in zip(schedule, schedule[1:]) if list_at == masses_at + 1)
        passes = await drive_schedule(bench, r, schedule)
        passed, held = passed + passes.passed, held + passes.held
        await skip(dut, 4)
    await bench.finish()
    dut._log.info(f"true items passed {passed} times and were held back {held} times, "
                  f"{tight} lists in the clock after the masses before")
    bench.fail.check(tight > 50, f"test: {tight} lists in the clock after the masses before")
    bench.fail.check(passed > 1000 and held > 1000, "test: prescalers not met both ways")
    bench.fail.done()
