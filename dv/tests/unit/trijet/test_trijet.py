import math

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_jet_list, pack_tag, unpack_tag,
                    pack_pair_codes, unpack_trijets, Settings, pack_unit_banks, Jet, EMPTY, Failures, long_run,
                    ROW_LAST, DETA_MAX, row_eta, N_PAIRS)
from vymodel import mass, trijet
from vymodel.mass import Masses
from vytb import svpack

PKG = svpack.package()
EVENT_CLKS = 81
LAT_PAIRS = 8  # list to the pair codes of the engine
LAT_TRIJETS = 11  # list to codes and counts, PHASE_MASS
LAT_MAX = 2  # codes and counts to the largest code
ET_MAX = 0xFFFF
SAT = 0xFFFFFF
MANT_W = 18
MANT_TOP = 1 << (MANT_W - 1)
MANT_FULL = (1 << MANT_W) - 1
EXP_LAST = 62
ACCURACY = 2.0**-11
N_WIN = 4

# numbering of the specification, lexicographic
TRIPLETS = [(0, 1, 2), (0, 1, 3), (0, 1, 4), (0, 1, 5), (0, 2, 3), (0, 2, 4), (0, 2, 5), (0, 3, 4), (0, 3, 5),
            (0, 4, 5), (1, 2, 3), (1, 2, 4), (1, 2, 5), (1, 3, 4), (1, 3, 5), (1, 4, 5), (2, 3, 4), (2, 3, 5),
            (2, 4, 5), (3, 4, 5)]
PAIR_INDEX = {(i, j): p for p, (i, j) in enumerate((i, j) for i in range(12) for j in range(i + 1, 12))}


def check_constants():
    params = PKG.params
    want = {"LAT_PAIR": LAT_TRIJETS, "LAT_PAIR_CODES": LAT_PAIRS, "LAT_TRIJET_MAX": LAT_MAX,
            "N_TRIPLETS": len(TRIPLETS), "N_TRIJET_WINDOWS": N_WIN}
    wrong = {k: (params.get(k), v) for k, v in want.items() if params.get(k) != v}
    assert not wrong, f"package differs from the specification (package, specification): {wrong}"
    assert list(trijet.TRIPLETS) == TRIPLETS, "model triplet numbering differs from the specification"
    assert list(mass.PAIRS) == sorted(PAIR_INDEX, key=PAIR_INDEX.get), "model pair numbering differs"


check_constants()


# THE RULE, AS THE SPECIFICATION STATES IT
def code_of(exp, mant):
    return (exp << MANT_W) | mant


def rule_code(codes):
    if SAT in codes:
        return SAT
    exps = [c >> MANT_W for c in codes]
    mants = [c & MANT_FULL for c in codes]
    top = max(exps)
    aligned = [m >> (top - e) if top - e < MANT_W else 0 for m, e in zip(mants, exps)]
    total = sum(aligned)
    if total == 0:
        return 0
    if total >= 1 << (MANT_W + 1):
        mant, exp = total >> 2, top + 2
    elif total >= 1 << MANT_W:
        mant, exp = total >> 1, top + 1
    else:
        mant, exp = total, top
    return SAT if exp > EXP_LAST else code_of(exp, mant)


def triplet_pairs(i, j, k):
    return PAIR_INDEX[(i, j)], PAIR_INDEX[(i, k)], PAIR_INDEX[(j, k)]


def rule_trijets(jets, deta, code, settings):
    """Codes, window counts and largest code of an event from the rules."""
    codes = [0] * len(TRIPLETS)
    valid = []
    for t, (i, j, k) in enumerate(TRIPLETS):
        if jets[i].valid and jets[j].valid and jets[k].valid:
            valid.append(t)
            codes[t] = rule_code([code[p] for p in triplet_pairs(i, j, k)])
    counts = []
    for win in settings.trijet_window:
        n = 0
        for t in valid:
            members = TRIPLETS[t]
            pairs = triplet_pairs(*members)
            if (win.m2_low <= codes[t] <= win.m2_high and all(jets[m].et >= win.et_min for m in members)
                    and max(deta[p] for p in pairs) <= win.deta_max):
                n += 1
        counts.append(n)
    largest = max((codes[t] for t in valid), default=0)
    return codes, counts, largest


def four_vector_m2(jets):
    """float64 m2 of massless jets at their row and column centres, E, px, py and pz summed."""
    e = px = py = pz = np.float64(0.0)
    for j in jets:
        et = np.float64(j.et)
        eta = np.float64(row_eta(j.row))
        phi = np.deg2rad((np.float64(j.phi) + 0.5) * np.float64(5.0))
        e += et * np.cosh(eta)
        px += et * np.cos(phi)
        py += et * np.sin(phi)
        pz += et * np.sinh(eta)
    return float(e * e - px * px - py * py - pz * pz)


def decode(code):
    """m x 2^(E - 33) of a code below all ones."""
    return math.ldexp(code & MANT_FULL, (code >> MANT_W) - 33) if code else 0.0


# EVENTS
class Event:
    """A list with the pair codes and dEta the engine would hand over, or codes given per pair."""

    def __init__(self, jets, bank, codes=None, detas=None):
        self.jets = list(jets) + [EMPTY] * (12 - len(jets))
        self.bank = bank
        self.code = [0] * N_PAIRS
        self.deta = [0] * N_PAIRS
        self.valid = [0] * N_PAIRS
        for p, (i, j) in enumerate(mass.PAIRS):
            a, b = self.jets[i], self.jets[j]
            if not (a.valid and b.valid):
                continue
            self.valid[p] = 1
            self.code[p], self.deta[p] = mass.pair_code(a, b)
            if codes and (i, j) in codes:
                self.code[p] = codes[(i, j)]
            if detas and (i, j) in detas:
                self.deta[p] = detas[(i, j)]
        self.tag = None

    def masses(self):
        return Masses(deta=list(self.deta), code=list(self.code))


def real_jet(r, row=None, phi=None, sat_rate=0.05):
    if r.random() < sat_rate:
        return Jet(1, 1, r.randint(0, ROW_LAST) if row is None else row, r.randint(0, 71) if phi is None else phi,
                   ET_MAX)
    et = r.choice([r.randint(0, 60), r.randint(0, 2000), r.randint(0, ET_MAX), r.randint(1, ET_MAX)])
    return Jet(1, 0, r.randint(0, ROW_LAST) if row is None else row, r.randint(0, 71) if phi is None else phi, et)


def separated(a, b):
    return abs(a.row - b.row) >= 5 or mass.delta_phi(a.phi, b.phi) >= 5


def real_list(r, count=None, sat_rate=0.05):
    """Sorted and separated, packed to the front, as the jet sorter gives it."""
    count = r.choice([0, 1, 2, 3, 4, 5, 6, 6, 7, 9, 12, 12]) if count is None else count
    jets = []
    while len(jets) < count:
        j = real_jet(r, sat_rate=sat_rate)
        if all(separated(j, q) for q in jets):
            jets.append(j)
    jets.sort(key=Jet.key)
    return jets + [EMPTY] * (12 - count)


def scattered_list(r):
    """Valid entries in any slot, stale fields in the empty ones."""
    slots = []
    for _ in range(12):
        if r.random() < 0.6:
            slots.append(real_jet(r))
        elif r.random() < 0.5:
            slots.append(Jet(0, r.randint(0, 1), r.randint(0, ROW_LAST), r.randint(0, 71), r.randint(0, ET_MAX)))
        else:
            slots.append(EMPTY)
    return slots


def random_code(r):
    kind = r.random()
    if kind < 0.08:
        return 0
    if kind < 0.14:
        return SAT
    return code_of(r.randint(1, EXP_LAST), MANT_TOP | r.getrandbits(MANT_W - 1))


def near_codes(r):
    """Codes of one region, so that alignment and carries matter."""
    base = r.randint(1, EXP_LAST)
    out = {}
    for i in range(6):
        for j in range(i + 1, 6):
            if r.random() < 0.1:
                out[(i, j)] = r.choice([0, SAT])
            else:
                exp = min(max(base - r.choice([0, 0, 1, 2, 5, 17, 18, 19, 30]), 1), EXP_LAST)
                out[(i, j)] = code_of(exp, MANT_TOP | r.getrandbits(MANT_W - 1))
    return out


def random_settings(r, event=None):
    s = Settings()
    pool = [0, SAT]
    ets = [0, ET_MAX]
    detas = [0, DETA_MAX]
    if event is not None:
        ref = trijet.trijets(event.jets, event.masses(), s)
        pool += [c + d for c in ref.codes for d in (-1, 0, 1) if 0 <= c + d <= SAT]
        ets += [j.et + d for j in event.jets[:6] for d in (-1, 0, 1) if j.valid and 0 <= j.et + d <= ET_MAX]
        detas += [x + d for x in event.deta for d in (-1, 0, 1) if 0 <= x + d <= DETA_MAX]
    for w in s.trijet_window:
        if r.random() < 0.15:
            continue
        lo, hi = sorted([r.choice(pool + [r.getrandbits(24)]), r.choice(pool + [r.getrandbits(24)])])
        if r.random() < 0.1:
            lo, hi = hi, lo
        w.m2_low, w.m2_high = (lo, hi) if r.random() < 0.8 else r.choice([(lo, SAT), (0, hi)])
        w.et_min = r.choice(ets) if r.random() < 0.7 else 0
        w.deta_max = r.choice(detas) if r.random() < 0.7 else DETA_MAX
    return s


# BENCH
class Bench:
    def __init__(self, dut, check_hold=False):
        self.dut = dut
        self.fail = Failures(dut._log)
        self.r = rng("driver")
        self.banks = [Settings(), Settings()]
        self.expected = {}  # (port, cycle) -> (event, codes, counts, largest)
        self.checked = 0
        self.check_hold = check_hold
        self.held = None  # (trijets_o, tag, max_code_o) expected between events
        self.last = {"codes": None, "max": None}
        self.model_checked = 0
        self.watcher = cocotb.start_soon(self.monitor())

    def program(self, bank, settings):
        self.banks[bank] = settings
        self.dut.settings_i.value = pack_unit_banks("trijet_settings_t", *self.banks)

    def expect(self, ev, list_cycle):
        settings = self.banks[ev.bank]
        codes, counts, largest = rule_trijets(ev.jets, ev.deta, ev.code, settings)
        ref = trijet.trijets(ev.jets, ev.masses(), settings)
        same = list(ref.codes) == codes and list(ref.win_count) == counts and ref.max_code == largest
        self.fail.check(same, f"test: model {list(ref.codes)} {list(ref.win_count)} {ref.max_code:06x} differs "
                              f"from the rule {codes} {counts} {largest:06x} for {ev.jets[:6]}")
        self.model_checked += 1
        want = (ev, list(ref.codes), list(ref.win_count), ref.max_code)
        self.expected[("trijets", list_cycle + LAT_TRIJETS)] = want
        self.expected[("max", list_cycle + LAT_TRIJETS + LAT_MAX)] = want
        return want

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycle = cycle_now()
            if resolved(dut.trijets_valid_o):
                self.observe_trijets(cycle)
            elif self.check_hold and self.last["codes"] is not None:
                self.fail.check(resolved(dut.trijets_o) == self.last["codes"],
                                f"cycle {cycle}: trijets_o changed before the next event")
            if resolved(dut.max_valid_o):
                self.observe_max(cycle)
            elif self.check_hold and self.last["max"] is not None:
                self.fail.check(resolved(dut.max_code_o) == self.last["max"],
                                f"cycle {cycle}: max_code_o changed before the next event")

    def observe_trijets(self, cycle):
        dut = self.dut
        want = self.expected.pop(("trijets", cycle), None)
        if not self.fail.check(want is not None, f"cycle {cycle}: trijets_valid_o without a list "
                                                 f"{LAT_TRIJETS} clocks before"):
            return
        ev, codes, counts, _ = want
        raw = resolved(dut.trijets_o)
        got_codes, got_counts = unpack_trijets(raw)
        self.last["codes"] = raw
        self.fail.check(unpack_tag(resolved(dut.trijets_tag_o)) == unpack_tag(ev.tag), f"cycle {cycle}: tag")
        for t, (got, exp) in enumerate(zip(got_codes, codes)):
            self.fail.check(got == exp, f"cycle {cycle} triplet {t} {TRIPLETS[t]}: code {got:06x}, model {exp:06x}"
                                        f" (pair codes {[f'{ev.code[p]:06x}' for p in triplet_pairs(*TRIPLETS[t])]})")
        self.fail.check(got_counts == counts, f"cycle {cycle}: window counts {got_counts}, model {counts} "
                                              f"(bank {ev.bank}: {self.banks[ev.bank].trijet_window})")
        self.checked += 1

    def observe_max(self, cycle):
        dut = self.dut
        want = self.expected.pop(("max", cycle), None)
        if not self.fail.check(want is not None, f"cycle {cycle}: max_valid_o without a list "
                                                 f"{LAT_TRIJETS + LAT_MAX} clocks before"):
            return
        got = resolved(dut.max_code_o)
        self.last["max"] = got
        self.fail.check(got == want[3], f"cycle {cycle}: largest code {got:06x}, model {want[3]:06x}")

    async def send(self, ev):
        """List now, pair codes LAT_PAIRS clocks later; returns in the clock after the pair codes."""
        dut = self.dut
        r = self.r
        await RisingEdge(dut.clk_i)
        ev.tag = pack_tag(r.getrandbits(12), r.getrandbits(16), ev.bank)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = ev.tag
        dut.list_i.value = pack_jet_list(ev.jets)
        want = self.expect(ev, cycle_now())
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        dut.list_tag_i.value = r.getrandbits(29)
        dut.list_i.value = pack_jet_list(scattered_list(r))
        await skip(dut, LAT_PAIRS - 1)
        dut.pairs_valid_i.value = 1
        dut.pairs_i.value = pack_pair_codes(ev.valid, ev.deta, ev.code)
        await RisingEdge(dut.clk_i)
        dut.pairs_valid_i.value = 0
        return want

    async def event(self, ev, spacing=EVENT_CLKS):
        await self.send(ev)
        await skip(self.dut, spacing - LAT_PAIRS - 2)

    async def finish(self):
        await skip(self.dut, LAT_TRIJETS + LAT_MAX + 2)
        self.watcher.cancel()
        for key in sorted(self.expected, key=lambda k: k[1]):
            self.fail.check(False, f"cycle {key[1]}: no {key[0]} output")
        self.dut._log.info(f"{self.checked} events checked, {self.model_checked} model results against the rule")
        self.fail.done()


async def setup(dut, check_hold=False):
    dut.settings_i.value = pack_unit_banks("trijet_settings_t", Settings(), Settings())
    for name in ("list_valid_i", "list_tag_i", "list_i", "pairs_valid_i", "pairs_i"):
        getattr(dut, name).value = 0
    await start(dut)
    return Bench(dut, check_hold)


def three_jets(bank, codes, ets=(900, 800, 700), detas=None, extra=()):
    """Jets 0 to 2 valid (triplet 0 alone), with the pair codes ij, ik, jk given."""
    jets = [Jet(1, 0, 10 + 10 * n, 20 * n, et) for n, et in enumerate(ets)] + list(extra)
    pairs = dict(zip([(0, 1), (0, 2), (1, 2)], codes))
    return Event(jets, bank, codes=pairs, detas=detas)


# TESTS
def normalized(total, top):
    """Code of an aligned integer sum whose largest exponent is top, as the rule normalizes it."""
    if total == 0:
        return 0
    carry = 2 if total >= 1 << (MANT_W + 1) else 1 if total >= 1 << MANT_W else 0
    return SAT if top + carry > EXP_LAST else code_of(top + carry, total >> carry)


@cocotb.test()
async def test_trijet_alignment_shifts(dut):
    """Largest code at mantissa 2^17 beside codes 0 to 19 binades lower, in each pair position, against the
    exact integer sum and the model."""
    bench = await setup(dut)
    r = rng()
    worst = 0.0
    cases = 0
    for shift in range(20):
        for top in (20, 61 - 2 * shift, 60):
            for position in range(3):
                for low_mant in (MANT_FULL, MANT_TOP | r.getrandbits(MANT_W - 1)):
                    for other_shift in (shift, r.randint(0, 19)):
                        codes = [0, 0, 0]
                        codes[position] = code_of(top, MANT_TOP)
                        codes[(position + 1) % 3] = code_of(top - shift, low_mant)
                        codes[(position + 2) % 3] = code_of(top - other_shift, MANT_FULL)
                        # integer sum in units of the largest code's mantissa LSB
                        total = MANT_TOP + (low_mant >> shift) + (MANT_FULL >> other_shift)
                        want = normalized(total, top)
                        bench.fail.check(rule_code(codes) == want, f"test: rule {rule_code(codes):06x}, integer sum "
                                                                   f"{total} gives {want:06x}")
                        exact = MANT_TOP + low_mant * 2.0**-shift + MANT_FULL * 2.0**-other_shift
                        worst = max(worst, (exact - total) / exact)
                        _, codes_out, _, _ = await bench.send(three_jets(r.randint(0, 1), codes))
                        bench.fail.check(codes_out[0] == want, f"test: model {codes_out[0]:06x}, integer sum "
                                                               f"{want:06x}")
                        await skip(dut, 20 - LAT_PAIRS - 2)
                        cases += 1
    await bench.finish()
    dut._log.info(f"{cases} alignment cases, largest alignment loss {worst:.3e} relative "
                  f"({worst / 2.0**-16:.3f} of 2^-16)")
    bench.fail.check(worst <= 2.0**-16, f"test: alignment loss {worst:.3e} above 2^-16")
    bench.fail.done()


@cocotb.test()
async def test_trijet_saturation(dut):
    """A saturated pair in each position, sums that carry into E + 1 and E + 2, and exponent overflow from 62
    to all ones against the largest exponent that stays a code."""
    bench = await setup(dut)
    r = rng()
    cases = []
    normal = code_of(30, MANT_TOP | 12345)
    for position in range(3):
        codes = [normal, normal, normal]
        codes[position] = SAT
        cases.append(codes)
    cases.append([SAT, SAT, SAT])
    cases.append([SAT, 0, 0])
    for top in (EXP_LAST, EXP_LAST - 1, EXP_LAST - 2, 17, 2, 1):
        low = max(top - 1, 1)
        # sums of 2^17, 2^18 - 1, 2^18, 3 x 2^17, 2^19 - 1, 2^19 and above
        cases.append([code_of(top, MANT_TOP), 0, 0])
        cases.append([code_of(top, MANT_TOP), code_of(low, MANT_FULL), 0])
        cases.append([code_of(top, MANT_TOP), code_of(top, MANT_TOP), 0])
        cases.append([code_of(top, MANT_TOP), code_of(top, MANT_TOP), code_of(top, MANT_TOP)])
        cases.append([code_of(top, MANT_FULL), code_of(top, MANT_TOP), code_of(top, MANT_TOP)])
        cases.append([code_of(top, MANT_FULL), code_of(top, MANT_FULL), code_of(max(top - 16, 1), MANT_TOP)])
        cases.append([code_of(top, MANT_FULL), code_of(top, MANT_FULL), code_of(max(top - 17, 1), MANT_TOP)])
        cases.append([code_of(top, MANT_FULL), code_of(top, MANT_FULL), code_of(top, MANT_FULL)])
    # sums near 2^18 and 2^19 after alignment
    cases.append([code_of(40, MANT_FULL), code_of(22, MANT_FULL), 0])
    cases.append([code_of(40, MANT_FULL), code_of(40, MANT_TOP), code_of(21, MANT_FULL)])
    cases.append([0, 0, 0])
    cases.append([0, code_of(5, MANT_TOP), 0])
    seen = set()
    for codes in cases:
        want = rule_code(codes)
        seen.add("sat" if want == SAT else "zero" if want == 0 else f"exp{want >> MANT_W}")
        for order in ((0, 1, 2), (2, 0, 1)):
            await bench.event(three_jets(r.randint(0, 1), [codes[n] for n in order]), spacing=20)
    await bench.finish()
    bench.fail.check({"sat", "zero", f"exp{EXP_LAST}", "exp1"} <= seen, f"test: outcomes {sorted(seen)}")
    bench.fail.done()


@cocotb.test()
async def test_trijet_few_jets(dut):
    """Lists of 0, 1 and 2 valid jets give no valid triplet, code 0 and counts 0 with windows that take
    every code; 3 valid jets anywhere in the first six give exactly one triplet."""
    bench = await setup(dut)
    r = rng()
    s = Settings()  # reset windows take every valid triplet
    bench.program(0, s)
    bench.program(1, s)
    for count in (0, 1, 2):
        for _ in range(4):
            slots = r.sample(range(6), count) + r.sample(range(6, 12), r.randint(0, 6))
            jets = [real_jet(r) if n in slots else EMPTY for n in range(12)]
            codes = {(i, j): SAT for i in range(12) for j in range(i + 1, 12)}
            ev = Event(jets, r.randint(0, 1), codes=codes)
            _, _, counts, largest = await bench.send(ev)
            bench.fail.check(counts == [0] * N_WIN and largest == 0, f"test: model counts {counts} for {count} jets")
            await skip(dut, EVENT_CLKS - LAT_PAIRS - 2)
    for slots in ((0, 1, 2), (3, 4, 5), (0, 2, 5), (1, 3, 4)):
        jets = [real_jet(r) if n in slots else Jet(0, 0, 5, 5, 100) for n in range(12)]
        _, codes, counts, _ = await bench.send(Event(jets, r.randint(0, 1)))
        bench.fail.check(counts == [1] * N_WIN, f"test: model counts {counts} for one triplet")
        await skip(dut, EVENT_CLKS - LAT_PAIRS - 2)
    await bench.finish()


@cocotb.test()
async def test_trijet_seventh_jet(dut):
    """Jets 6 to 11 with the largest ET and saturated or huge pair codes never enter a triplet, a count or the
    largest code."""
    bench = await setup(dut)
    r = rng()
    s = Settings()
    s.trijet_window[1].m2_low = SAT
    s.trijet_window[2].et_min = 60000
    s.trijet_window[3].deta_max = 10
    bench.program(0, s)
    bench.program(1, s)
    for k in range(24):
        first = [Jet(1, 0, 10 + 3 * n, 11 * n, 1000 - 10 * n) for n in range(6)]
        if k % 3 == 1:
            first[r.randint(0, 5)] = EMPTY
        rest = [Jet(1, int(k % 2 == 0), 40 + n, 5 + 11 * n, ET_MAX) for n in range(6)]
        codes = {}
        detas = {}
        for i in range(12):
            for j in range(i + 1, 12):
                if j >= 6:
                    codes[(i, j)] = SAT if k % 2 == 0 else code_of(EXP_LAST, MANT_FULL)
                    detas[(i, j)] = 0
                elif k % 4 == 3:
                    codes[(i, j)] = code_of(r.randint(1, 40), MANT_TOP | r.getrandbits(17))
        ev = Event(first + rest, k % 2, codes=codes, detas=detas)
        _, _, counts, largest = await bench.send(ev)
        bench.fail.check(counts[1] == 0 and counts[2] == 0 and largest != SAT,
                         f"test: jets 6 to 11 reach the model {counts} {largest:06x}")
        await skip(dut, EVENT_CLKS - LAT_PAIRS - 2)
    await bench.finish()


def edge_windows(r, ev, t):
    """Each window on one edge of triplet t: code low, code high, ET minimum and dEta maximum, at the value, one
    below and one above, the other edges open."""
    ref_codes, _, _ = rule_trijets(ev.jets, ev.deta, ev.code, Settings())
    members = TRIPLETS[t]
    code = ref_codes[t]
    et = min(ev.jets[m].et for m in members)
    deta = max(ev.deta[p] for p in triplet_pairs(*members))
    s = Settings()
    w = s.trijet_window
    w[0].m2_low = min(max(code + r.choice([-1, 0, 1]), 0), SAT)
    w[1].m2_high = min(max(code + r.choice([-1, 0, 1]), 0), SAT)
    w[2].et_min = min(max(et + r.choice([-1, 0, 1]), 0), ET_MAX)
    w[3].deta_max = min(max(deta + r.choice([-1, 0, 1]), 0), DETA_MAX)
    if r.random() < 0.3:
        # all four edges in one window
        k = r.randint(0, 3)
        w[k].m2_low, w[k].m2_high = code, code
        w[k].et_min, w[k].deta_max = et, deta
    return s


@cocotb.test()
async def test_trijet_window_edges(dut):
    """Window code low and high, ET minimum and dEta maximum at a triplet's value and on either side, in both
    banks, on real and on driven codes, with the extremes 0, all ones, ET 65,535 and dEta 0 and 95."""
    bench = await setup(dut)
    r = rng()
    counts_seen = [set() for _ in range(N_WIN)]
    for k in range(300 if long_run() else 120):
        bank = k % 2
        if k % 3 == 0:
            jets = real_list(r, count=r.choice([3, 5, 6, 6]))
            ev = Event(jets, bank)
        else:
            jets = [real_jet(r, sat_rate=0.02) for _ in range(6)] + [EMPTY] * 6
            detas = {(i, j): r.choice([0, 1, DETA_MAX - 1, DETA_MAX, r.randint(0, DETA_MAX)])
                     for i in range(6) for j in range(i + 1, 6)}
            ev = Event(jets, bank, codes=near_codes(r), detas=detas)
        valid = [t for t, m in enumerate(TRIPLETS) if all(ev.jets[n].valid for n in m)]
        s = edge_windows(r, ev, r.choice(valid)) if valid else Settings()
        bench.program(bank, s)
        _, _, counts, _ = await bench.send(ev)
        for w in range(N_WIN):
            counts_seen[w].add(counts[w])
        await skip(dut, EVENT_CLKS - LAT_PAIRS - 2)

    # extremes
    top = [Jet(1, 0, 0, 0, ET_MAX), Jet(1, 0, ROW_LAST, 20, ET_MAX), Jet(1, 0, 30, 40, ET_MAX),
           Jet(1, 0, 30, 60, ET_MAX - 1)] + [EMPTY] * 8
    same_row = [Jet(1, 0, 30, 6 * n, 5000 - n) for n in range(6)] + [EMPTY] * 6
    sat = [Jet(1, 1, 4, 0, ET_MAX), Jet(1, 0, 20, 30, 400), Jet(1, 0, 40, 50, 300)] + [EMPTY] * 9
    extremes = []
    s = Settings()
    s.trijet_window[0].m2_low = SAT
    s.trijet_window[1].et_min = ET_MAX
    s.trijet_window[2].deta_max = 0
    s.trijet_window[3].deta_max = DETA_MAX - 1
    extremes.append(s)
    s = Settings()
    s.trijet_window[0].m2_low, s.trijet_window[0].m2_high = 1, 0
    s.trijet_window[1].m2_high = 0
    s.trijet_window[2].m2_low, s.trijet_window[2].m2_high = SAT, SAT
    s.trijet_window[3].m2_high = SAT - 1
    extremes.append(s)
    for s in extremes:
        for jets in (top, same_row, sat):
            for bank in (0, 1):
                bench.program(bank, s)
                await bench.event(Event(jets, bank))
    await bench.finish()
    dut._log.info(f"window counts seen {[sorted(c) for c in counts_seen]}")
    bench.fail.check(all(len(c) >= 3 for c in counts_seen), "test: window edges met too few counts")
    bench.fail.done()


@cocotb.test()
async def test_trijet_largest_code(dut):
    """Largest code in every triplet position, all ones, zero, and only invalid triplets."""
    bench = await setup(dut)
    r = rng()
    for t, (i, j, k) in enumerate(TRIPLETS):
        jets = [Jet(1, 0, 5 + 9 * n, 12 * n, 3000 - n) for n in range(6)] + [EMPTY] * 6
        codes = {(a, b): code_of(r.randint(10, 30), MANT_TOP | r.getrandbits(17)) for a in range(6)
                 for b in range(a + 1, 6)}
        for pair in ((i, j), (i, k), (j, k)):
            codes[pair] = code_of(50, MANT_TOP | r.getrandbits(17))
        _, model_codes, _, largest = await bench.send(Event(jets, t % 2, codes=codes))
        bench.fail.check(largest == model_codes[t] and model_codes.count(largest) == 1,
                         f"test: largest not in triplet {t}")
        await skip(dut, 20 - LAT_PAIRS - 2)
    shapes = [
        {pair: SAT for pair in [(3, 4)]},
        {pair: 0 for pair in PAIR_INDEX},
        {pair: code_of(EXP_LAST, MANT_FULL) for pair in PAIR_INDEX},
    ]
    for codes in shapes:
        jets = [Jet(1, 0, 5 + 9 * n, 12 * n, 3000 - n) for n in range(6)] + [EMPTY] * 6
        await bench.event(Event(jets, r.randint(0, 1), codes=codes), spacing=20)
    for count in (0, 1, 2):
        jets = [Jet(1, 1, 5 + 9 * n, 12 * n, ET_MAX) for n in range(count)] + [EMPTY] * (12 - count)
        await bench.event(Event(jets, r.randint(0, 1)), spacing=20)
    await bench.finish()


@cocotb.test()
async def test_trijet_latency(dut):
    """Codes and counts exactly LAT_TRIJETS clocks after list_valid_i with the pair codes at list + 8, the
    largest code 2 clocks later, nothing valid on any other clock, and both outputs held until the next event."""
    bench = await setup(dut, check_hold=True)
    r = rng()
    bench.program(0, random_settings(r))
    bench.program(1, random_settings(r))
    for spacing in [EVENT_CLKS] * 6 + [40, 20, 14, 12, 11] * 3:
        await bench.event(Event(real_list(r), r.randint(0, 1)), spacing=spacing)
    await bench.finish()


@cocotb.test()
async def test_trijet_banks(dut):
    """Each event takes the windows of the bank in its list tag while the other bank differs."""
    bench = await setup(dut, check_hold=True)
    r = rng()
    for k in range(60):
        ev = Event(real_list(r, count=r.choice([4, 6, 8])), k % 2)
        own = random_settings(r, ev)
        other = random_settings(r, ev)
        bench.program(ev.bank, own)
        bench.program(1 - ev.bank, other)
        await bench.send(ev)
        # the other bank is rewritten while the event is in flight
        bench.program(1 - ev.bank, random_settings(r, ev))
        await skip(dut, EVENT_CLKS - LAT_PAIRS - 2)
    await bench.finish()


class Accuracy:
    def __init__(self, log):
        self.log = log
        self.worst = 0.0
        self.worst_case = None
        self.worst_close = 0.0
        self.count = 0
        self.reference_gap = 0.0

    def add(self, fail, jets, codes):
        for t, members in enumerate(TRIPLETS):
            three = [jets[m] for m in members]
            if not all(j.valid for j in three) or codes[t] == SAT:
                continue
            ref = four_vector_m2(three)
            model_ref = trijet.m2_float_trijet(three)
            if ref:
                self.reference_gap = max(self.reference_gap, abs(model_ref - ref) / ref)
            got = decode(codes[t])
            if ref == 0.0:
                fail.check(got == 0.0, f"zero mass {three} gave code {codes[t]:06x}")
                continue
            err = abs(got - ref) / ref
            if all(separated(a, b) for a, b in ((three[0], three[1]), (three[0], three[2]), (three[1], three[2]))):
                self.count += 1
                if err > self.worst:
                    self.worst, self.worst_case = err, three
                fail.check(err <= ACCURACY, f"triplet {three}: code {codes[t]:06x} is {err:.3e} from float64")
            else:
                self.worst_close = max(self.worst_close, err)

    def report(self):
        self.log.info(f"{self.count} separated unsaturated triplets against float64, worst {self.worst:.3e} "
                      f"({self.worst / ACCURACY:.3f} of 2^-11) at {self.worst_case}; closer jets (no target) "
                      f"{self.worst_close:.3e}; model reference within {self.reference_gap:.1e} of the test's")


@cocotb.test()
async def test_trijet_random(dut):
    """Random lists, real pair codes and driven ones, random windows in both banks, against the model; the
    codes of separated real lists within 2^-11 of float64."""
    bench = await setup(dut)
    r = rng()
    accuracy = Accuracy(dut._log)
    for k in range(4000 if long_run() else 500):
        kind = r.random()
        bank = r.randint(0, 1)
        if kind < 0.6:
            ev = Event(real_list(r), bank)
        elif kind < 0.8:
            ev = Event(scattered_list(r), bank)
        else:
            codes = near_codes(r) if r.random() < 0.5 else {(i, j): random_code(r) for i in range(12)
                                                            for j in range(i + 1, 12)}
            ev = Event(real_list(r, count=r.choice([3, 6, 7, 12])), bank, codes=codes,
                       detas={(i, j): r.randint(0, DETA_MAX) for i in range(6) for j in range(i + 1, 6)})
        if k % 7 == 0:
            bench.program(bank, random_settings(r, ev))
        _, codes, _, _ = await bench.send(ev)
        if kind < 0.8:
            accuracy.add(bench.fail, ev.jets, codes)
        await skip(dut, r.choice([EVENT_CLKS, 14, 20]) - LAT_PAIRS - 2)
    await bench.finish()
    accuracy.report()
    bench.fail.check(accuracy.count > 500, f"test: only {accuracy.count} triplets against float64")
    bench.fail.check(accuracy.reference_gap < 1e-9, f"test: model and test float64 differ by {accuracy.reference_gap}")
    bench.fail.done()


@cocotb.test()
async def test_trijet_reset_mid_event(dut):
    """An event in the unit at a reset, before or after its pair codes, gives no outputs, and events after the
    release are exact."""
    bench = await setup(dut)
    r = rng()
    for cut in (2, 6, 8, 10):
        ev = Event(real_list(r, count=6), r.randint(0, 1))
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 1
        dut.list_tag_i.value = pack_tag(1, 2, ev.bank)
        dut.list_i.value = pack_jet_list(ev.jets)
        await RisingEdge(dut.clk_i)
        dut.list_valid_i.value = 0
        if cut > LAT_PAIRS:
            await skip(dut, LAT_PAIRS - 1)
            dut.pairs_valid_i.value = 1
            dut.pairs_i.value = pack_pair_codes(ev.valid, ev.deta, ev.code)
            await RisingEdge(dut.clk_i)
            dut.pairs_valid_i.value = 0
            await skip(dut, cut - LAT_PAIRS - 2)
        else:
            await skip(dut, cut - 2)
        # the reset goes low at the clock of the cut
        await reset(dut, 2)
        await skip(dut, LAT_TRIJETS + LAT_MAX + 4)
    bench.fail.check(bench.checked == 0, "outputs from events cut by a reset")
    for _ in range(10):
        await bench.event(Event(real_list(r), r.randint(0, 1)))
    await bench.finish()
