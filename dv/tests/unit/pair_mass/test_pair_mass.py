import cocotb
from cocotb.triggers import RisingEdge, ReadOnly, ClockCycles

import numpy as np

from backtb import (start, reset, cycle_now, skip, rng, resolved, pack_jet_list, pack_tag, unpack_tag, unpack_masses,
                    unpack_pair_codes, Settings, pack_unit_banks, Jet, EMPTY, Failures, long_run, ETA_POS, DETA_MAX,
                    ROW_LAST, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, row_eta)
from vymodel import mass

LAT_PAIR = 11
LAT_PAIR_CODES = 8  # list to the pair codes on pairs_o
EVENT_CLKS = 81
LIST_SPACING_MIN = 11  # the engine's own limit, below the event spacing
ACCURACY = 2.0**-11
ET_MAX = 0xFFFF
FORWARD_EDGE_ROWS = [0, 1, 2, 3, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, 60, 61, 62, ROW_LAST]


def position_deta(row_a, row_b):
    """dEta of two rows from the package positions, independent of the model."""
    return abs(ETA_POS[row_a] - ETA_POS[row_b])


def centre_m2(a, b):
    """float64 m2 of two jets at their row centres."""
    dphi = mass.delta_phi(a.phi, b.phi)
    return float(2.0 * np.float64(a.et) * np.float64(b.et)
                 * (np.cosh(np.float64(row_eta(a.row)) - np.float64(row_eta(b.row)))
                    - np.cos(np.deg2rad(np.float64(5.0) * dphi))))


# STIMULUS
def separated(a, b):
    return abs(a[0] - b[0]) >= 5 or mass.delta_phi(a[1], b[1]) >= 5


def random_et(r):
    kind = r.random()
    if kind < 0.25:
        return r.randint(0, 60)
    if kind < 0.5:
        return r.randint(0, 2000)
    if kind < 0.9:
        return r.randint(0, ET_MAX)
    return r.choice([1, 2, 255, 256, 4095, 4096, ET_MAX - 1, ET_MAX])


def random_list(r, real=True):
    """A list of up to 12 jets. Real lists are sorted, separated and packed to the front."""
    count = r.choice([0, 1, 2, 3, 5, 8, 11, 12, 12, 12])
    places = []
    while len(places) < count:
        p = (r.choice([r.randint(0, ROW_LAST), r.choice(FORWARD_EDGE_ROWS)]), r.randint(0, 71))
        if real and not all(separated(p, q) for q in places):
            continue
        if p in places:
            continue
        places.append(p)
    jets = []
    for row, phi in places:
        if r.random() < 0.05:
            jets.append(Jet(1, 1, row, phi, ET_MAX))
        else:
            jets.append(Jet(1, 0, row, phi, random_et(r)))
    if real:
        jets.sort(key=Jet.key)
        return jets + [EMPTY] * (12 - count)
    slots = [EMPTY] * 12
    free = list(range(12))
    r.shuffle(free)
    for jet, slot in zip(jets, free):
        slots[slot] = jet
    for slot in free[count:]:
        if r.random() < 0.5:
            slots[slot] = Jet(0, r.randint(0, 1), r.randint(0, ROW_LAST), r.randint(0, 71), r.randint(0, ET_MAX))
    return slots


def directed_lists():
    out = []
    # smallest ET at the minimum separation
    out.append([Jet(1, 0, 20, 10, 40), Jet(1, 0, 20, 15, 30)] + [EMPTY] * 10)
    out.append([Jet(1, 0, 20, 10, 40), Jet(1, 0, 25, 10, 30)] + [EMPTY] * 10)
    out.append([Jet(1, 0, 3, 0, 1), Jet(1, 0, 8, 0, 1)] + [EMPTY] * 10)
    # saturated pair at the largest dEta, and the largest unsaturated value
    out.append([Jet(1, 1, 0, 5, ET_MAX), Jet(1, 1, ROW_LAST, 41, ET_MAX)] + [EMPTY] * 10)
    out.append([Jet(1, 0, 0, 5, ET_MAX), Jet(1, 0, ROW_LAST, 41, ET_MAX), Jet(1, 1, 30, 23, ET_MAX)] + [EMPTY] * 9)
    out.append([Jet(1, 0, ROW_LAST, 5, ET_MAX), Jet(1, 1, 0, 41, ET_MAX), Jet(1, 0, 0, 23, ET_MAX)] + [EMPTY] * 9)
    # the central pair of the largest dEta of version 1.1
    out.append([Jet(1, 0, ROW_CENTRAL_FIRST, 5, ET_MAX), Jet(1, 0, ROW_CENTRAL_LAST, 41, ET_MAX)] + [EMPTY] * 10)
    # phi wrap
    out.append([Jet(1, 0, 10, 0, 500), Jet(1, 0, 10, 71, 400), Jet(1, 0, 30, 36, 300),
                Jet(1, 0, 40, 1, 200)] + [EMPTY] * 8)
    # zero ET on a valid jet
    out.append([Jet(1, 0, 10, 10, 900), Jet(1, 0, 30, 40, 0)] + [EMPTY] * 10)
    # full list, every dEta and dPhi class
    out.append([Jet(1, 0, 5 * k, (17 * k) % 72, 6000 - 400 * k) for k in range(11)]
               + [Jet(1, 0, ROW_LAST, 70, 1)])
    # every forward row with each other and with both central edges
    edge = FORWARD_EDGE_ROWS
    out.append([Jet(1, 0, row, (6 * k) % 72, 9000 - 500 * k) for k, row in enumerate(edge)] + [EMPTY] * (12 - len(edge)))
    out.append([Jet(1, 0, row, 0, 40000 - 3000 * k) for k, row in enumerate(edge)] + [EMPTY] * (12 - len(edge)))
    # rows at both sides of each central-forward boundary, 5 phi apart
    out.append([Jet(1, 0, ROW_CENTRAL_FIRST - 1, 10, 700), Jet(1, 0, ROW_CENTRAL_FIRST, 15, 600),
                Jet(1, 0, ROW_CENTRAL_LAST, 40, 500), Jet(1, 0, ROW_CENTRAL_LAST + 1, 45, 400)] + [EMPTY] * 8)
    # no jets
    out.append([EMPTY] * 12)
    return out


def window_settings(r, pool, jets=None):
    """Windows with edges on codes and dEta values that occur, so the inclusive limits are exercised."""
    deta_pool = [0, 1, DETA_MAX - 1, DETA_MAX] + [r.randint(0, DETA_MAX) for _ in range(4)]
    if jets is not None:
        for i, j in mass.PAIRS:
            if jets[i].valid and jets[j].valid:
                d = position_deta(jets[i].row, jets[j].row)
                deta_pool += [d, max(d - 1, 0), min(d + 1, DETA_MAX)]
    s = Settings()
    for w in s.window:
        kind = r.random()
        if kind < 0.15:
            continue
        a, b = sorted([r.choice(pool), r.choice(pool)])
        if kind < 0.3:
            a = b
        elif kind < 0.4:
            a, b = b, a
        w.m2_low, w.m2_high = a, b
        lo, hi = sorted([r.choice(deta_pool), r.choice(deta_pool)])
        w.deta_low, w.deta_high = (lo, hi) if r.random() < 0.9 else (hi, lo)
    return s


def code_pool(lists):
    pool = {0, mass.CODE_SATURATED}
    for jets in lists:
        for i, j in mass.PAIRS:
            code, _ = mass.pair_code(jets[i], jets[j])
            pool.add(code)
            pool.add(min(code + 1, mass.CODE_SATURATED))
            pool.add(max(code - 1, 0))
    return sorted(pool)


# CHECKS
class Scoreboard:
    def __init__(self, log):
        self.log = log
        self.fail = Failures(log)
        self.expected = {}  # cycle -> (tag, jets, settings)
        self.expected_pairs = {}  # cycle -> (jets, cycle of the masses)
        self.pairs_seen = {}  # cycle of the masses -> pair codes on pairs_o at list + 8
        self.pair_events = 0
        self.events = 0
        self.pairs = 0
        self.worst = 0.0
        self.worst_case = None
        self.worst_close = 0.0
        self.detas = set()            # dEta of the valid pairs seen
        self.saturated_detas = set()

    def expect(self, cycle, tag, jets, settings):
        self.expected[cycle + LAT_PAIR] = (tag, jets, settings)
        self.expect_pairs(cycle, jets)

    def expect_pairs(self, cycle, jets):
        self.expected_pairs[cycle + LAT_PAIR_CODES] = (jets, cycle + LAT_PAIR)

    def observe_pairs(self, cycle, pairs):
        """pairs_o at pairs_valid_o: valid bits, codes and dEta of every pair of the list LAT_PAIR_CODES before."""
        want = self.expected_pairs.pop(cycle, None)
        if not self.fail.check(want is not None, f"cycle {cycle}: pairs_valid_o without a list {LAT_PAIR_CODES} "
                                                 "clocks before"):
            return
        jets, masses_cycle = want
        self.pair_events += 1
        self.pairs_seen[masses_cycle] = pairs
        valid, deta, code = pairs
        for p, (i, j) in enumerate(mass.PAIRS):
            want_code, want_deta = mass.pair_code(jets[i], jets[j])
            both = int(bool(jets[i].valid and jets[j].valid))
            self.fail.check((valid[p], code[p], deta[p]) == (both, want_code, want_deta),
                            f"cycle {cycle} pair {p} ({i},{j}) on pairs_o: valid {valid[p]} code {code[p]:06x} "
                            f"dEta {deta[p]}, model {both} {want_code:06x} {want_deta}")

    def observe(self, cycle, valid, tag, masses, pairs_now=None):
        want = self.expected.pop(cycle, None)
        if want is None:
            self.fail.check(not valid, f"cycle {cycle}: masses_valid_o without a list {LAT_PAIR} clocks before")
            return
        if not self.fail.check(valid, f"cycle {cycle}: no masses_valid_o {LAT_PAIR} clocks after the list"):
            return
        tag_in, jets, settings = want
        self.events += 1
        ref = mass.pair_masses(jets, settings)
        got = masses
        self.fail.check(unpack_tag(tag) == unpack_tag(tag_in), f"cycle {cycle}: tag {unpack_tag(tag)} != {unpack_tag(tag_in)}")
        for p, (i, j) in enumerate(mass.PAIRS):
            ok = got.code[p] == ref.code[p] and got.deta[p] == ref.deta[p]
            self.fail.check(ok, f"cycle {cycle} pair {p} ({i},{j}) {jets[i]} {jets[j]}: "
                                f"code {got.code[p]:06x} dEta {got.deta[p]}, model {ref.code[p]:06x} dEta {ref.deta[p]}")
            both = jets[i].valid and jets[j].valid
            want_deta = position_deta(jets[i].row, jets[j].row) if both else 0
            self.fail.check(ref.deta[p] == want_deta, f"pair {p}: model dEta {ref.deta[p]}, row positions give {want_deta}")
            if both:
                self.detas.add(want_deta)
                if got.code[p] == mass.CODE_SATURATED:
                    self.saturated_detas.add(want_deta)
            self.accuracy(jets[i], jets[j], got.code[p])
        self.fail.check(got.max_code == ref.max_code, f"cycle {cycle}: max {got.max_code:06x}, model {ref.max_code:06x}")
        # the pair codes of the same event, held on pairs_o from list + 8 to the masses
        early = self.pairs_seen.pop(cycle, None)
        if self.fail.check(early is not None,
                           f"cycle {cycle}: masses without pair codes {LAT_PAIR - LAT_PAIR_CODES} clocks before"):
            self.fail.check(early[1] == got.deta and early[2] == got.code,
                            f"cycle {cycle}: pair codes on pairs_o differ from the masses of the same event")
            if pairs_now is not None:
                self.fail.check(pairs_now == early, f"cycle {cycle}: pairs_o changed before the next event")
        self.fail.check(got.win_count == ref.win_count, f"cycle {cycle}: windows {got.win_count}, model {ref.win_count}")

    def accuracy(self, a, b, code):
        if not (a.valid and b.valid) or a.sat or b.sat:
            return
        self.pairs += 1
        deta = position_deta(a.row, b.row)
        dphi = mass.delta_phi(a.phi, b.phi)
        ref = centre_m2(a, b)
        got = mass.decode(code)
        if ref == 0.0:
            self.fail.check(code == 0, f"zero mass {a} {b} gave code {code:06x}")
            return
        err = abs(got - ref) / ref
        if abs(a.row - b.row) >= 5 or dphi >= 5:
            if err > self.worst:
                self.worst, self.worst_case = err, (a.et, b.et, deta, dphi)
            self.fail.check(err <= ACCURACY, f"accuracy {err:.3e} > 2^-11 for ET {a.et},{b.et} dEta {deta} dPhi {dphi}")
        else:
            self.worst_close = max(self.worst_close, err)

    def report(self):
        self.log.info(f"{self.events} lists, {self.pairs} valid unsaturated pairs checked against float64 at the "
                      f"row centres, {len(self.detas)} dEta values from {min(self.detas, default=None)} to "
                      f"{max(self.detas, default=None)}")
        if self.pairs:
            self.log.info(f"worst relative error at >= 5 rows or phi apart: {self.worst:.3e} "
                          f"({self.worst / ACCURACY:.3f} of 2^-11) at ET, ET, dEta, dPhi = {self.worst_case}")
            self.log.info(f"worst relative error closer than 5 (no target): {self.worst_close:.3e}")
        self.fail.check(not self.expected, f"{len(self.expected)} lists got no masses")
        self.fail.check(not self.expected_pairs, f"{len(self.expected_pairs)} lists got no pair codes")
        self.log.info(f"{self.pair_events} pair code outputs checked")
        self.fail.done()


async def monitor(dut, board):
    """Wakes on every rising edge of masses_valid_o and on the clock after it."""
    pairs = cocotb.start_soon(monitor_pairs(dut, board))
    try:
        while True:
            await RisingEdge(dut.masses_valid_o)
            await ReadOnly()
            cycle = cycle_now()
            board.observe(cycle, 1, int(dut.masses_tag_o.value), unpack_masses(resolved(dut.masses_o)),
                          unpack_pair_codes(resolved(dut.pairs_o)))
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if resolved(dut.masses_valid_o):
                board.observe(cycle + 1, 1, int(dut.masses_tag_o.value), unpack_masses(resolved(dut.masses_o)),
                              unpack_pair_codes(resolved(dut.pairs_o)))
    finally:
        pairs.cancel()


async def monitor_pairs(dut, board):
    """Wakes on every rising edge of pairs_valid_o and on the clock after it."""
    while True:
        await RisingEdge(dut.pairs_valid_o)
        await ReadOnly()
        cycle = cycle_now()
        board.observe_pairs(cycle, unpack_pair_codes(resolved(dut.pairs_o)))
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if resolved(dut.pairs_valid_o):
            board.observe_pairs(cycle + 1, unpack_pair_codes(resolved(dut.pairs_o)))


async def run_lists(dut, board, lists, settings_of, gap=EVENT_CLKS):
    """Drive one list per event and check the masses of each."""
    r = rng("driver")
    banks = [Settings(), Settings()]
    watcher = cocotb.start_soon(monitor(dut, board))
    for jets in lists:
        await RisingEdge(dut.clk_i)
        bank = r.randint(0, 1)
        banks[bank] = settings_of(jets)
        dut.settings_i.value = pack_unit_banks("mass_settings_t", *banks)
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), bank)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(jets)
        board.expect(cycle_now(), tag, jets, banks[bank])
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        if r.random() < 0.3:
            dut.list_i.value = pack_jet_list(random_list(r, real=False))
            dut.list_tag_i.value = r.getrandbits(29)
        await skip(dut, gap - 2)
    await ClockCycles(dut.clk_i, LAT_PAIR + 2)
    watcher.cancel()
    for cycle in sorted(board.expected):
        board.fail.check(False, f"cycle {cycle}: no masses_valid_o {LAT_PAIR} clocks after the list")
    board.expected.clear()


async def setup(dut):
    dut.list_valid_i.value = 0
    dut.list_tag_i.value = 0
    dut.list_i.value = 0
    dut.settings_i.value = pack_unit_banks("mass_settings_t", Settings(), Settings())
    await start(dut)


@cocotb.test()
async def directed_pairs(dut):
    """DR8 smallest pair, saturated and unsaturated pairs at the largest dEta, forward rows, phi wrap, empty slots,
    window edges."""
    await setup(dut)
    board = Scoreboard(dut._log)
    r = rng()
    lists = directed_lists()

    def settings_of(jets):
        return window_settings(r, code_pool([jets]), jets)

    await run_lists(dut, board, lists * 4, settings_of)
    board.report()
    assert board.worst_case is not None
    assert DETA_MAX in board.detas and DETA_MAX in board.saturated_detas, "no pair at the largest dEta"


@cocotb.test()
async def random_lists(dut):
    """Random real and unsorted lists, one per event, each bank with its own windows."""
    await setup(dut)
    board = Scoreboard(dut._log)
    r = rng()
    count = 20000 if long_run() else 1000
    lists = [random_list(r, real=r.random() < 0.8) for _ in range(count)]

    def settings_of(jets):
        return window_settings(r, code_pool([jets]), jets)

    await run_lists(dut, board, lists, settings_of)
    board.report()


@cocotb.test()
async def reset_mid_event(dut):
    """A list in the pipeline at a reset gives no masses, and lists after the release are exact."""
    await setup(dut)
    board = Scoreboard(dut._log)
    r = rng()
    watcher = cocotb.start_soon(monitor(dut, board))
    # the reset starts 2 clocks after the delay, ahead of the masses of the list
    for delay in (1, 4, 8):
        await RisingEdge(dut.clk_i)
        jets = random_list(r)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = pack_tag(1, 2, 0)
        dut.list_i.value = pack_jet_list(jets)
        if delay + 2 > LAT_PAIR_CODES:
            # the reset comes after the pair codes have left
            board.expect_pairs(cycle_now(), jets)
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        await skip(dut, delay)
        await reset(dut, 2)
        await skip(dut, LAT_PAIR + 4)
    watcher.cancel()
    board.fail.check(board.events == 0, f"{board.events} masses from lists cut by a reset")
    board.fail.check(not board.expected_pairs, "pair codes of a list cut after list + 8 missing")
    board.pairs_seen.clear()

    def settings_of(jets):
        return window_settings(r, code_pool([jets]), jets)

    await run_lists(dut, board, directed_lists(), settings_of)
    board.report()


@cocotb.test()
async def lists_eleven_apart(dut):
    """Lists at the closest spacing the engine takes, 11 clocks, with fixed banks."""
    await setup(dut)
    board = Scoreboard(dut._log)
    r = rng()
    lists = [random_list(r, real=r.random() < 0.8) for _ in range(300)]
    pool = code_pool(lists[:30])
    banks = [window_settings(r, pool), window_settings(r, pool)]
    dut.settings_i.value = pack_unit_banks("mass_settings_t", *banks)
    watcher = cocotb.start_soon(monitor(dut, board))
    for jets in lists:
        await RisingEdge(dut.clk_i)
        bank = r.randint(0, 1)
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), bank)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(jets)
        board.expect(cycle_now(), tag, jets, banks[bank])
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        await skip(dut, LIST_SPACING_MIN - 2)
    await skip(dut, LAT_PAIR + 2)
    watcher.cancel()
    board.report()


async def run_fixed(dut, board, lists, banks, spacing=LIST_SPACING_MIN):
    """Lists spacing clocks apart with fixed banks, banks alternating."""
    dut.settings_i.value = pack_unit_banks("mass_settings_t", *banks)
    watcher = cocotb.start_soon(monitor(dut, board))
    for k, jets in enumerate(lists):
        await RisingEdge(dut.clk_i)
        bank = k % 2
        tag = pack_tag(k % 4096, k, bank)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = tag
        dut.list_i.value = pack_jet_list(jets)
        board.expect(cycle_now(), tag, jets, banks[bank])
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        await skip(dut, spacing - 2)
    await skip(dut, LAT_PAIR + 2)
    watcher.cancel()


def deta_windows(edges):
    """Windows that take every code and cut on dEta alone, one per (low, high)."""
    s = Settings()
    for w, (low, high) in zip(s.window, edges):
        w.m2_low, w.m2_high = 0, mass.CODE_SATURATED
        w.deta_low, w.deta_high = low, high
    return s


@cocotb.test()
async def forward_deta_windows(dut):
    """dEta from the row positions for forward, boundary and central pairs, the largest dEta with a
    saturated pair, an unsaturated pair and the largest unsaturated m2, and window dEta cuts at 0, at
    dEta values of forward pairs and their neighbours, and at the largest dEta."""
    await setup(dut)
    board = Scoreboard(dut._log)
    top = ROW_LAST
    far = position_deta(0, top)
    near_far = position_deta(0, top - 1)
    boundary = position_deta(ROW_CENTRAL_FIRST - 1, ROW_CENTRAL_FIRST)
    outer = position_deta(0, 1)
    lists = [
        [Jet(1, 1, 0, 5, ET_MAX), Jet(1, 1, top, 41, ET_MAX)] + [EMPTY] * 10,
        [Jet(1, 0, 0, 5, ET_MAX), Jet(1, 0, top, 41, ET_MAX)] + [EMPTY] * 10,
        [Jet(1, 0, top, 0, ET_MAX), Jet(1, 0, 0, 36, ET_MAX)] + [EMPTY] * 10,
        [Jet(1, 0, 0, 10, 300), Jet(1, 0, top, 11, 200)] + [EMPTY] * 10,
        [Jet(1, 0, 0, 5, 900), Jet(1, 1, top, 41, ET_MAX), Jet(1, 0, top - 1, 20, 800)] + [EMPTY] * 9,
        [Jet(1, 0, row, (6 * k) % 72, 9000 - 500 * k) for k, row in enumerate(FORWARD_EDGE_ROWS)]
        + [EMPTY] * (12 - len(FORWARD_EDGE_ROWS)),
        [Jet(1, 0, 2, 0, 500), Jet(1, 0, 2, 30, 400), Jet(1, 0, 61, 50, 300), Jet(1, 0, 61, 60, 200)] + [EMPTY] * 8,
        [Jet(1, 0, ROW_CENTRAL_FIRST - 1, 10, 700), Jet(1, 0, ROW_CENTRAL_FIRST, 15, 600),
         Jet(1, 0, ROW_CENTRAL_LAST, 40, 500), Jet(1, 0, ROW_CENTRAL_LAST + 1, 45, 400)] + [EMPTY] * 8,
        [Jet(1, 0, 30, 0, 800), Jet(1, 0, 30, 20, 700)] + [EMPTY] * 10,
    ]
    edges = [[(0, 0), (far, far), (0, far), (near_far, far), (near_far + 1, far), (0, near_far - 1),
              (boundary, boundary), (outer, outer)],
             [(1, far - 1), (far, 0), (boundary - 1, boundary + 1), (outer + 1, near_far), (far - 1, far),
              (0, 1), (0, boundary - 1), (far, far)]]
    banks = [deta_windows(edges[0]), deta_windows(edges[1])]
    await run_fixed(dut, board, lists * 2, banks, spacing=EVENT_CLKS)
    board.report()
    for want in (0, far, near_far, boundary, outer):
        assert want in board.detas, f"no valid pair at dEta {want}"
    assert far in board.saturated_detas, "no saturated pair at the largest dEta"
    largest = mass.pair_code(lists[2][0], lists[2][1])[0]
    assert largest != mass.CODE_SATURATED, "the model gives the largest unsaturated pair the saturated code"


def row_pair_lists(r):
    """Lists that hold every pair of rows, each jet 6 phi from the next so every pair is checked."""
    lists = []
    for a in range(ROW_LAST + 1):
        for block in (range(1, 12), range(12, 23), range(23, (ROW_LAST + 1) // 2 + 1)):
            rows = [a] + [(a + d) % (ROW_LAST + 1) for d in block]
            jets = [Jet(1, 0, row, 6 * k, random_et(r) if r.random() < 0.7 else r.randint(30000, ET_MAX))
                    for k, row in enumerate(rows)]
            jets.sort(key=Jet.key)
            lists.append(jets + [EMPTY] * (12 - len(jets)))
    same = [Jet(1, 0, row, 6 * k, r.randint(1, ET_MAX)) for k, row in enumerate([0, 0, 3, 3, 60, 60, 63, 63, 30, 30])]
    lists.append(sorted(same, key=Jet.key) + [EMPTY] * 2)
    return lists


@cocotb.test()
async def accuracy_every_row_pair(dut):
    """m2 of every pair of rows (every dEta the table holds) against float64 at the row centres."""
    await setup(dut)
    board = Scoreboard(dut._log)
    r = rng("rows")
    lists = row_pair_lists(r)
    pool = code_pool(lists[:20])
    banks = [window_settings(r, pool), window_settings(r, pool)]
    await run_fixed(dut, board, lists, banks)
    board.report()
    every = {abs(ETA_POS[a] - ETA_POS[b]) for a in range(ROW_LAST + 1) for b in range(ROW_LAST + 1)}
    missing = sorted(every - board.detas)
    assert not missing, f"dEta values of no checked pair: {missing}"
