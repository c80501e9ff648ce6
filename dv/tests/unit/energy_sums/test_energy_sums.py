import math

import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (start, reset, rng, cycle_now, skip, resolved, pack_jet_list, pack_tag, unpack_tag,
                    unpack_sums, Settings, pack_unit_banks, Jet, EMPTY, Failures, long_run, ROW_LAST,
                    ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST)
from vymodel.sums import energy_sums, mht_phi, COS_TABLE, SIN_TABLE, MHT_TAN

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
        self.seen = []  # (jets, sums) of every event checked
        self.atan2_checked = 0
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
        self.fail.check(got == ref,
                        f"cycle {cycle}: {got}, model {ref} for {[j for j in jets if j.valid]}")
        self.checked += 1
        self.seen.append((jets, got))
        self.check_direction(cycle, jets, ref, got)

    def check_direction(self, cycle, jets, ref, got):
        """MHT_PHI against float64 atan2 away from the column boundaries, and the jet distances from it."""
        if ref.mht_x or ref.mht_y:
            column, gap = true_column(ref.mht_x, ref.mht_y)
            if gap > BOUNDARY_GAP:
                self.atan2_checked += 1
                self.fail.check(got.mht_phi == column, f"cycle {cycle}: MHT_PHI {got.mht_phi}, atan2 of "
                                                       f"({ref.mht_x}, {ref.mht_y}) gives column {column}")
        for j, jet in enumerate(jets):
            if jet.valid:
                d = abs(jet.phi - got.mht_phi)
                self.fail.check(got.dphi_mht[j] == min(d, 72 - d), f"cycle {cycle}: DPHI_MHT[{j}] "
                                                                    f"{got.dphi_mht[j]} for phi {jet.phi} and "
                                                                    f"MHT_PHI {got.mht_phi}")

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
        self.dut._log.info(f"{self.checked} sums checked, {self.atan2_checked} directions against atan2")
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



# MHT DIRECTION
COLUMN_RAD = math.radians(5.0)
BOUNDARY_GAP = 2.0**-18  # atan2 is not compared closer than this to a column boundary
COLUMN_ET_MAX = 11 * ET_MAX  # one column of a list that holds another
AXIS_COLUMNS = {(1, 0): 0, (1, 1): 9, (0, 1): 18, (-1, 1): 27, (-1, 0): 36, (-1, -1): 45, (0, -1): 54, (1, -1): 63}


def true_column(x, y):
    """floor(atan2 / 5 deg) with the angle in [0, 360), and the angle's distance to the nearest boundary."""
    angle = math.atan2(y, x) % (2 * math.pi)
    column = min(int(angle // COLUMN_RAD), 71)
    return column, min(angle - column * COLUMN_RAD, (column + 1) * COLUMN_RAD - angle)


def cancels(p):
    q = (p + 36) % 72
    return COS_TABLE[p] + COS_TABLE[q] == 0 and SIN_TABLE[p] + SIN_TABLE[q] == 0


assert all(cancels(p) for p in range(72)), "cosine and sine tables not antisymmetric"


def e_range(lo, hi, fixed, coef):
    """Inclusive range of e with lo < fixed + e * coef <= hi."""
    if coef == 0:
        return (0, COLUMN_ET_MAX) if lo < fixed <= hi else (1, 0)
    if coef > 0:
        return (lo - fixed) // coef + 1, (hi - fixed) // coef
    c = -coef
    return -((hi - fixed) // c), -((lo - fixed) // c) - 1


def column_jets(column, total, rows):
    """Jets of one column that carry the total ET, 65,535 at most each."""
    count = -(-total // ET_MAX)
    ets = [total // count + (1 if n < total % count else 0) for n in range(count)] if count else []
    return [Jet(1, 0, rows.pop(), column, et) for et in ets]


def sorted_list(jets):
    jets = sorted(jets, key=Jet.key)
    assert len(jets) <= 12
    return jets + [EMPTY] * (12 - len(jets))


def jets_for_mht(x, y, r, pair_columns=()):
    """A list whose MHT is exactly (x, y), from two columns around the opposite direction, with back-to-back
    pairs of equal jets at pair_columns, which cancel. None when no such list is found."""
    rows = r.sample(range(ROW_LAST + 1), 40)
    pairs = []
    for p in pair_columns:
        et = r.randint(1, ET_MAX)
        pairs += [Jet(1, 0, rows.pop(), p, et), Jet(1, 0, rows.pop(), (p + 36) % 72, et)]
    if x == 0 and y == 0:
        return sorted_list(pairs)
    # floor(-s / 2^16) = x  <=>  -(x + 1) * 2^16 < s <= -x * 2^16, and the same for y
    bounds = ((-(x + 1) << 16, -x << 16), (-(y + 1) << 16, -y << 16))
    target = (-(x + 0.5) * 65536, -(y + 0.5) * 65536)
    centre = (math.atan2(target[1], target[0]) % (2 * math.pi)) / COLUMN_RAD - 0.5
    base = math.floor(centre)
    for da, db in ((0, 1), (-1, 1), (-1, 2), (0, 2), (-2, 2), (-2, 3), (-3, 3)):
        a, b = (base + da) % 72, (base + db) % 72
        ca, sa, cb, sb = COS_TABLE[a], SIN_TABLE[a], COS_TABLE[b], SIN_TABLE[b]
        det = ca * sb - cb * sa
        ea = (target[0] * sb - target[1] * cb) / det
        eb = (ca * target[1] - sa * target[0]) / det
        if not (-64 < ea < COLUMN_ET_MAX + 64 and -64 < eb < COLUMN_ET_MAX + 64):
            continue
        start = min(max(round(ea), 0), COLUMN_ET_MAX)
        for step in range(0, 129):
            va = start + (step + 1) // 2 * (1 if step % 2 else -1)
            if not 0 <= va <= COLUMN_ET_MAX:
                continue
            lo_x, hi_x = e_range(*bounds[0], va * ca, cb)
            lo_y, hi_y = e_range(*bounds[1], va * sa, sb)
            lo, hi = max(lo_x, lo_y, 0), min(hi_x, hi_y, COLUMN_ET_MAX)
            if lo > hi:
                continue
            vb = min(max(round(eb), lo), hi)
            if -(-va // ET_MAX) - (-vb // ET_MAX) + len(pairs) > 12:
                break
            free = list(rows)
            out = sorted_list(column_jets(a, va, free) + column_jets(b, vb, free) + pairs)
            got = energy_sums(out, Settings())
            assert (got.mht_x, got.mht_y) == (x, y), f"list for ({x}, {y}) gives ({got.mht_x}, {got.mht_y})"
            return out
    return None


def boundary_neighbours(k, radius):
    """The two integer vectors of about this length on either side of the model's boundary into column k."""
    beta = k * COLUMN_RAD
    points = []
    for i in range(-60, 61):
        angle = beta + i * 0.4 / radius
        point = (round(radius * math.cos(angle)), round(radius * math.sin(angle)))
        if not points or points[-1] != point:
            points.append(point)
    for before, after in zip(points, points[1:]):
        if mht_phi(*before) == (k - 1) % 72 and mht_phi(*after) == k:
            return [before, after]
    raise AssertionError(f"no vectors across boundary {k} at length {radius}")


def unfold(quadrant, x, y):
    """The vector of a quadrant whose folded form is (x, y)."""
    return [(x, y), (-y, x), (-x, -y), (y, -x)][quadrant]


def exact_ties():
    """Vectors exactly on a tangent line, y * 2^20 = x * T[k] or x * 2^20 = y * T[k], where the tangent has a
    factor of 2 so that the components fit, in every quadrant, with the column the rule gives them and the
    vectors one unit off the line."""
    out = []
    for k, tangent in enumerate(MHT_TAN, 1):
        g = math.gcd(tangent, 1 << 20)
        a, b = tangent // g, (1 << 20) // g
        if b > 600000:
            continue
        for x, y, column in ((b, a, k), (a, b, 18 - k)):
            for quadrant in range(4):
                out.append((unfold(quadrant, x, y), 18 * quadrant + column))
                for dx, dy in ((0, 1), (0, -1), (1, 0), (-1, 0)):
                    out.append((unfold(quadrant, x + dx, y + dy), None))
    return out


async def send_vectors(bench, dut, r, vectors, pair_columns=lambda v: ()):
    """One event per vector; returns the vectors for which no list was found."""
    missed = []
    for v in vectors:
        jets = jets_for_mht(*v, r, pair_columns(v))
        if jets is None:
            # a long vector needs the whole list
            jets = jets_for_mht(*v, r)
        if jets is None:
            missed.append(v)
            continue
        await bench.send(jets, r.randint(0, 1), r)
        await skip(dut, 12)
    return missed


@cocotb.test()
async def mht_phi_boundaries(dut):
    """Both sides of every column boundary at lengths 600,000 and 3,000, vectors exactly on the tangent lines
    and one unit off them, vectors 2^-17 rad and more from each boundary and mid-column, against the model bit
    for bit and against atan2."""
    bench = await setup(dut)
    r = rng()
    vectors = []
    for k in range(72):
        for radius in (600000, 3000):
            vectors += boundary_neighbours(k, radius)
        beta = k * COLUMN_RAD
        for offset, radius in ((2.0**-17, 600000), (-(2.0**-17), 600000), (0.01, 3000), (-0.01, 3000),
                               (COLUMN_RAD / 2, r.randint(20, 700000))):
            vectors.append((round(radius * math.cos(beta + offset)), round(radius * math.sin(beta + offset))))
    ties = exact_ties()
    for v, column in ties:
        if column is not None:
            bench.fail.check(mht_phi(*v) == column, f"test: model gives the tie {v} column {mht_phi(*v)}, "
                                                    f"the rule {column}")
    bench.fail.check(len(ties) >= 4 * 4 * 2 * 5, f"test: {len(ties)} tie vectors")
    vectors += [v for v, _ in ties]
    missed = await send_vectors(bench, dut, r, vectors)
    await bench.finish()
    sides = set()
    for jets, got in bench.seen:
        column, gap = true_column(got.mht_x, got.mht_y)
        if gap < 2.0**-12:
            sides.add((round((math.atan2(got.mht_y, got.mht_x) % (2 * math.pi)) / COLUMN_RAD) % 72, got.mht_phi))
    wanted = {(k, c) for k in range(72) for c in (k, (k - 1) % 72)}
    bench.fail.check(not missed, f"test: no list for {missed[:5]}")
    bench.fail.check(wanted <= sides, f"test: boundary sides not reached {sorted(wanted - sides)[:8]}")
    bench.fail.check(bench.atan2_checked >= 4 * 72, f"test: only {bench.atan2_checked} directions against atan2")
    bench.fail.done()


@cocotb.test()
async def mht_phi_axes_and_diagonals(dut):
    """Both axes and both diagonals in every direction from length 1 to 700,000, every vector with components
    -3 to 3, the zero vector from equal back-to-back jets, and the largest components a list makes."""
    bench = await setup(dut)
    r = rng()
    vectors = []
    for (ux, uy), column in AXIS_COLUMNS.items():
        for m in (1, 2, 3, 7, 1000, 65535, 300000, 500000 if ux and uy else 700000):
            vectors.append((ux * m, uy * m))
            bench.fail.check(mht_phi(ux * m, uy * m) == column, f"test: model gives ({ux * m}, {uy * m}) column "
                                                                  f"{mht_phi(ux * m, uy * m)}, specification {column}")
    vectors += [(x, y) for x in range(-3, 4) for y in range(-3, 4)]
    missed = await send_vectors(bench, dut, r, vectors)

    # zero vector, the two saturated jets of columns 2 and 38 among them
    lists = [sorted_list([Jet(1, 1, 10, 2, ET_MAX), Jet(1, 1, 40, 38, ET_MAX)])]
    for _ in range(8):
        lists.append(jets_for_mht(0, 0, r, r.sample(range(72), r.randint(1, 6))))
    # largest components: twelve jets of 65,535 in one column
    for column in range(72):
        lists.append(sorted_list([Jet(1, int(column % 5 == 0), 4 * n, column, ET_MAX) for n in range(12)]))
    for jets in lists:
        await bench.send(jets, r.randint(0, 1), r)
        await skip(dut, 12)
    await bench.finish()
    zero = [got for jets, got in bench.seen if not got.mht_x and not got.mht_y]
    bench.fail.check(len(zero) >= 10 and all(got.mht_phi == 0 for got in zero), "test: zero vectors")
    largest = max(max(abs(got.mht_x), abs(got.mht_y)) for _, got in bench.seen)
    dut._log.info(f"largest component {largest}")
    bench.fail.check(not missed, f"test: no list for {missed[:5]}")
    bench.fail.done()


@cocotb.test()
async def dphi_mht_wrap(dut):
    """MHT in columns 0, 1, 35, 36, 70 and 71 with jets at columns 0, 1, 35, 36, 37, 70 and 71, so that the
    distance wraps at 72 and reaches 36."""
    bench = await setup(dut)
    r = rng()
    vectors = []
    for column in (0, 1, 35, 36, 70, 71):
        for side in (0.1, 0.5, 0.9):
            angle = (column + side) * COLUMN_RAD
            radius = r.choice([50, 5000, 200000])
            vectors.append((round(radius * math.cos(angle)), round(radius * math.sin(angle))))
    pairs = [(0, 1, 35), (70, 71, 37), (0, 36, 1), (71, 35, 2)]
    missed = await send_vectors(bench, dut, r, vectors, lambda v: r.choice(pairs))
    await bench.finish()
    distances = {d for jets, got in bench.seen for j, d in enumerate(got.dphi_mht) if jets[j].valid}
    bench.fail.check(not missed, f"test: no list for {missed[:5]}")
    bench.fail.check({0, 1, 35, 36} <= distances, f"test: distances {sorted(distances)}")
    bench.fail.done()


@cocotb.test()
async def mht_phi_random_directions(dut):
    """Vectors of random direction and lengths from 1 to 700,000 (about the longest that twelve jets reach in
    every direction), with equal back-to-back jets in the rest of the list, against the model and atan2."""
    bench = await setup(dut)
    r = rng()
    vectors = []
    for _ in range(2000 if long_run() else 300):
        angle = r.uniform(0, 2 * math.pi)
        radius = math.exp(r.uniform(0, math.log(700000)))
        vectors.append((round(radius * math.cos(angle)), round(radius * math.sin(angle))))
    missed = await send_vectors(bench, dut, r, vectors, lambda v: r.sample(range(72), r.randint(0, 4)))
    await bench.finish()
    bench.fail.check(not missed, f"test: no list for {missed[:5]}")
    columns = {got.mht_phi for _, got in bench.seen}
    bench.fail.check(len(columns) == 72, f"test: {len(columns)} columns reached")
    bench.fail.done()
