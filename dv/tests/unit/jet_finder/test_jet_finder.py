import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import vytb  # noqa: F401  (puts the model on the path)
from vymodel import jets
from vymodel.rho import rho_term
from vymodel.settings import Settings
from vytb import svpack
from vytb.svpack import pack_unit_banks
from vytb.clock import start_clock, watchdog
from vytb.rowstream import EVENT_CLKS, RowBench, tag
from backtb import N_ROWS, ROW_LAST, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, FORWARD_ROWS, row_ctl

N_PHI = 72
PKG = svpack.package()
LATENCY = PKG.params["LAT_WINLM"]
CTOWER_ROW = PKG["ctower_row_t"]
CAND_ROW = PKG["cand_row_t"]
ROW_CTL = PKG["row_ctl_t"]
LAT_WSUM = PKG.params["LAT_WSUM"]
WSUM_ROW = svpack.Array(N_PHI, svpack.Logic(PKG.params["WIN_SUM_W"]))
RHO_T = PKG["rho_t"]
# RHO of an event pulses at its phase 82, 4 clocks after its row 0 enters at phase 78
RHO_AFTER_ROW0 = PKG.params["PHASE_RHO"] - PKG.params["PHASE_COND_ROW0"]
RHO_MAX = 15 << 12
AREA_MAX = 0xFFFF
N_GOOD = 36
LONG = vytb.long_run()


def seed_rng():
    return np.random.default_rng(int(os.environ.get("SEED", "1")) * 7919 + 17)


# EVENT SHAPES
def empty():
    return np.zeros((N_ROWS, N_PHI), dtype=np.int64)


def from_et(et):
    """Conditioned towers obey the conditioner: flag set exactly at 1,023."""
    et = np.asarray(et, dtype=np.int64)
    return et, et == 1023


def lone_towers():
    et = empty()
    for (r, p, e) in ((0, 0, 17), (20, 71, 1022), (55, 35, 1), (ROW_LAST, 50, 3), (30, 10, 1023)):
        et[r, p] = e
    return et


def straddle_phi0():
    et = empty()
    for dr in range(-3, 4):
        for dp in range(-3, 4):
            et[25 + dr, dp % N_PHI] = 200 - 20 * (abs(dr) + abs(dp)) + (dp == 0) * 3
    return et


def equal_pairs(offsets):
    """Pairs of equal towers at the given offsets, far enough apart not to meet."""
    et = empty()
    spots = [(r, p) for r in (8, 28, 48) for p in (6, 24, 42, 60)]
    for (dr, dp), (r, p) in zip(offsets, spots):
        et[r, p] = 300
        et[r + dr, (p + dp) % N_PHI] = 300
    return et


def plateau():
    et = empty()
    et[10:16, 20:30] = 150
    et[30:33, 70:72] = 90
    et[30:33, 0:2] = 90
    et[45:N_ROWS, 40:43] = 400
    return et


def eta_edges():
    et = empty()
    for r, p in ((0, 5), (1, 20), (2, 35), (3, 50), (ROW_LAST - 3, 5), (ROW_LAST - 2, 20), (ROW_LAST - 1, 35),
                 (ROW_LAST, 50)):
        for dr in range(-2, 3):
            for dp in range(-2, 3):
                if 0 <= r + dr < N_ROWS:
                    et[r + dr, (p + dp) % N_PHI] = 120 - 10 * (abs(dr) + abs(dp))
        et[r, p] += 5
    return et


def full_window(value, row=27, phi=0):
    et = empty()
    for dr in range(-4, 5):
        for dp in range(-4, 5):
            if 0 <= row + dr < N_ROWS:
                et[row + dr, (phi + dp) % N_PHI] = value
    return et


def random_full(rng):
    return rng.integers(0, 1023, size=(N_ROWS, N_PHI), endpoint=True)


def random_physics(rng):
    et = rng.integers(0, 12, size=(N_ROWS, N_PHI))
    for _ in range(rng.integers(1, 16)):
        r, p = rng.integers(0, N_ROWS), rng.integers(0, N_PHI)
        peak = rng.integers(20, 1024)
        width = rng.uniform(0.6, 2.5)
        for dr in range(-5, 6):
            for dp in range(-5, 6):
                if 0 <= r + dr < N_ROWS:
                    et[r + dr, (p + dp) % N_PHI] += int(peak * np.exp(-(dr * dr + dp * dp) / (2 * width ** 2)))
    if rng.random() < 0.3:
        et[rng.integers(0, N_ROWS, 3), rng.integers(0, N_PHI, 3)] = 1023
    return np.minimum(et, 1023)


def random_sparse_ties(rng):
    """Few distinct values, so that equal neighbours are common."""
    et = rng.choice([0, 0, 0, 5, 5, 9], size=(N_ROWS, N_PHI))
    return et


def blob(et, row, phi, peak, width=1):
    """A peaked cluster around (row, phi), phi wrapped, cut at the eta edges."""
    for dr in range(-2 * width, 2 * width + 1):
        for dp in range(-2 * width, 2 * width + 1):
            if 0 <= row + dr < N_ROWS:
                et[row + dr, (phi + dp) % N_PHI] = max(et[row + dr, (phi + dp) % N_PHI],
                                                       peak - 15 * (abs(dr) + abs(dp)))
    et[row, phi % N_PHI] = peak + 3


def forward_rows_event(phase):
    """A jet in every forward row, phi staggered so that no two are neighbours, phi 0 and 71 among them."""
    et = empty()
    for k, row in enumerate(FORWARD_ROWS):
        blob(et, row, (9 * k + 71 * phase) % N_PHI, 300 + 40 * k)
    return et


def boundary_wrap_event(offset):
    """Clusters straddling both central-forward boundaries and phi 0 at the same time."""
    et = empty()
    lower = ROW_CENTRAL_FIRST - 1 + offset
    upper = ROW_CENTRAL_LAST + offset
    blob(et, lower, 0, 500, width=2)
    blob(et, upper, N_PHI - 1, 450, width=2)
    blob(et, lower + 1, 36, 200)
    blob(et, upper + 1, 35 - 18, 220)
    return et


def boundary_ties():
    """Equal towers across each boundary, straight and diagonal, and across phi 0 at a boundary."""
    et = empty()
    pairs = []
    for first, second in ((ROW_CENTRAL_FIRST - 1, ROW_CENTRAL_FIRST), (ROW_CENTRAL_LAST, ROW_CENTRAL_LAST + 1)):
        pairs += [((first, 4), (second, 4)), ((first, 20), (second, 22)), ((first, 40), (second, 37)),
                  ((first, N_PHI - 1), (second, 0)), ((second, 57), (first, 60))]
    for a, b in pairs:
        et[a] = 300
        et[b] = 300
    return et


def every_row_event(value=200):
    """One lone tower in every row, 9 phi from the row before, so every row holds a local maximum."""
    et = empty()
    for row in range(N_ROWS):
        et[row, (9 * row) % N_PHI] = value + row
    return et


# BENCH
class JetBench:
    def __init__(self, dut, seeds=(1, 1)):
        self.dut = dut
        start_clock(dut.clk_i)
        self.bench = RowBench(dut, dut.clk_i, {"row_towers_i": CTOWER_ROW},
                              {"cands_o": CAND_ROW}, LATENCY, dut._log)
        self.banks = [Settings.default(), Settings.default()]
        self.set_seeds(*seeds)
        self.event_num = 0
        self.bcid = 100
        self.next_start = None
        self.slots_seen = 0
        self.rows_with_jets = set()
        self.em_rng = np.random.default_rng(int(os.environ.get("SEED", "1")) * 31 + 5)
        self.wsum_expected = {}   # cycle -> (row control, 72 sums)
        self.wsum_rows = 0
        self.bench.observers.append(self.check_wsum)
        self.rho_at = {}          # cycle -> packed rho_t
        self.rho_idle = 0
        self.bench.hooks.append(self.drive_rho)
        self.mode_jets = [0, 0]   # jets expected in PU_MODE 0 and 1

    def set_seeds(self, seed0, seed1):
        self.banks[0].seed_threshold = seed0
        self.banks[1].seed_threshold = seed1
        self.apply()

    def set_rows(self, bank, low, high):
        self.banks[bank].seed_row_min = low
        self.banks[bank].seed_row_max = high
        self.apply()

    def apply(self):
        self.dut.settings_i.value = pack_unit_banks("finder_settings_t", *self.banks)

    def drive_rho(self, cycle):
        self.dut.rho_i.value = self.rho_at.pop(cycle, self.rho_idle)

    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        self.bench.clear()
        self.wsum_expected.clear()
        self.rho_at.clear()
        dut.row_ctl_i.value = 0
        dut.row_towers_i.value = 0
        dut.rho_i.value = 0
        self.bench.in_reset = True
        await Timer(1, unit="ns")
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1
        self.bench.in_reset = False

    def add_event(self, et, bank=0, start=None, em=None, rho=0, good=N_GOOD):
        et, sat = from_et(et)
        model = jets.find_jets_settings(et, sat, self.banks[bank], rho)
        low, high = self.banks[bank].seed_row_min, self.banks[bank].seed_row_max
        outside = [row for row in range(N_ROWS) if not low <= row <= high and any(model.slots[row])]
        assert not outside, f"model declares jets in rows {outside} outside the seed rows {low} to {high}"
        self.rows_with_jets |= {row for row in range(N_ROWS) if any(model.slots[row])}
        if em is None:
            # jets ignore the em bit, so it is random
            em = self.em_rng.random((N_ROWS, N_PHI)) < self.em_rng.choice([0.0, 0.5, 1.0])
        if start is None:
            start = self.next_start if self.next_start is not None else self.bench.cycle + 4
        event_tag = tag(self.bcid, self.event_num & 0xFFFF, bank)
        self.rho_at[start + RHO_AFTER_ROW0] = RHO_T.pack({"valid": 1, "tag": event_tag, "rho": rho, "good": good})
        self.mode_jets[self.banks[bank].pu_mode] += len(model.candidates)
        for row in range(N_ROWS):
            towers = [{"em": int(em[row, p]), "sat": int(sat[row, p]), "et": int(et[row, p])} for p in range(N_PHI)]
            self.bench.add_row(start + row, row_ctl(row, event_tag),
                               {"row_towers_i": CTOWER_ROW.pack(towers)},
                               model.slots[row], self.compare)
            self.wsum_expected[start + row + LAT_WSUM] = (row_ctl(row, event_tag),
                                                          [int(x) for x in model.sum[row]])
        self.slots_seen += sum(1 for row in model.slots for s in row if s is not None)
        self.event_num += 1
        self.bcid = (self.bcid + 9) % 3564
        self.next_start = start + EVENT_CLKS
        self.last_model = model
        return start

    @staticmethod
    def compare(ctl, outputs, expected_slots):
        errors = []
        for slot, (got, exp) in enumerate(zip(outputs["cands_o"], expected_slots)):
            if exp is None:
                if got["valid"]:
                    errors.append(f"slot {slot}: candidate {got}, none expected")
            elif not got["valid"] or (got["phi"], got["et"], bool(got["sat"])) != exp:
                errors.append(f"slot {slot}: {got}, expected phi/et/sat {exp}")
        return errors

    def check_wsum(self, cycle):
        """9x9 sums of centre row c, LAT_WSUM clocks after row c went in."""
        dut = self.dut
        want = self.wsum_expected.pop(cycle, None)
        raw = dut.wsum_ctl_o.value
        if not raw.is_resolvable:
            if not self.bench.in_reset:
                self.bench.error(f"cycle {cycle}: wsum_ctl_o not known ({raw})")
            return
        ctl = ROW_CTL.unpack(int(raw))
        if self.bench.in_reset or want is None:
            if ctl["valid"]:
                self.bench.error(f"cycle {cycle}: wsum_ctl_o valid {ctl} with no row {LAT_WSUM} clocks before")
            return
        exp_ctl, exp_sums = want
        if ctl != exp_ctl:
            self.bench.error(f"cycle {cycle}: wsum_ctl_o {ctl}, expected {exp_ctl}")
            return
        value = dut.wsum_o.value
        if not value.is_resolvable:
            self.bench.error(f"cycle {cycle} row {ctl['row']}: wsum_o not known")
            return
        got = WSUM_ROW.unpack(int(value))
        self.wsum_rows += 1
        for phi in range(N_PHI):
            if got[phi] != exp_sums[phi]:
                self.bench.error(f"cycle {cycle} row {ctl['row']} event {ctl['tag']['event_num']} phi {phi}: "
                                 f"wsum {got[phi]}, model {exp_sums[phi]}")

    async def drain(self):
        last = max(self.bench.expected) if self.bench.expected else self.bench.cycle
        while self.bench.cycle <= last + 2:
            await RisingEdge(self.dut.clk_i)

    def finish(self):
        self.bench.running = False
        log = self.dut._log
        log.info(f"{self.bench.rows_checked} rows checked, {self.slots_seen} candidates expected "
                 f"({self.mode_jets[0]} with the donut, {self.mode_jets[1]} with RHO), "
                 f"{self.wsum_rows} window sum rows checked")
        assert not self.bench.expected or min(self.bench.expected) > self.bench.cycle, "rows not seen"
        assert not self.wsum_expected or min(self.wsum_expected) > self.bench.cycle, "window sum rows not seen"
        assert self.bench.errors == 0, f"{self.bench.errors} mismatches"


async def start_bench(dut, seeds=(1, 1), budget=200000):
    jb = JetBench(dut, seeds)
    cocotb.start_soon(watchdog(dut.clk_i, budget, "jet finder test"))
    cocotb.start_soon(jb.bench.run())
    await jb.reset()
    await ClockCycles(dut.clk_i, 3)
    return jb


@cocotb.test()
async def test_directed(dut):
    """Lone towers, phi wrap, ties in every direction, plateaus, eta edges, full windows."""
    jb = await start_bench(dut, seeds=(1, 6))
    offsets = [(dr, dp) for dr in range(-4, 5) for dp in range(-4, 5) if (dr, dp) != (0, 0)]
    events = [lone_towers(), straddle_phi0(), plateau(), eta_edges()]
    events += [equal_pairs(offsets[i:i + 12]) for i in range(0, len(offsets), 12)]
    events += [full_window(1022), full_window(1023), full_window(1022, 0, 71), full_window(1023, ROW_LAST, 36), full_window(1022, ROW_LAST - 1, 70)]
    for i, et in enumerate(events):
        jb.add_event(et, bank=i % 2)
    await jb.drain()
    jb.finish()


@cocotb.test()
async def test_random(dut):
    """Random events back to back at full occupancy and with physics-like jets."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(int(rng.integers(1, 40)), int(rng.integers(0, 400))), budget=2000000)
    n_events = 200 if LONG else 16
    kinds = [random_full, random_physics, random_sparse_ties]
    junk = rng.integers(0, 1 << 62)
    jb.bench.idle_payload["row_towers_i"] = int(junk)
    for i in range(n_events):
        bank = int(rng.integers(0, 2))
        start = None
        if rng.random() < 0.2 and jb.next_start is not None:
            start = jb.next_start + int(rng.integers(1, 40))
        jb.add_event(kinds[i % 3](rng), bank=bank, start=start)
    await jb.drain()
    jb.finish()


@cocotb.test()
async def test_bank_isolation(dut):
    """An event reads only the seed threshold and seed rows of its own bank while the other bank changes."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(2, 2))
    for i in range(6):
        bank = i % 2
        start = jb.add_event(random_physics(rng), bank=bank)
        while jb.bench.cycle < start + 20:
            await RisingEdge(dut.clk_i)
        other = 1 - bank
        jb.banks[other].seed_threshold = int(rng.integers(0, 1024))
        jb.banks[other].seed_row_min, jb.banks[other].seed_row_max = (int(x) for x in rng.integers(0, N_ROWS, 2))
        jb.dut.settings_i.value = pack_unit_banks("finder_settings_t", *jb.banks)
        while jb.bench.cycle < start + N_ROWS + LATENCY + 2:
            await RisingEdge(dut.clk_i)
        jb.next_start = jb.bench.cycle + 3
    await jb.drain()
    jb.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in the middle of an event, then events that must match the model (DR3)."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(3, 3))
    for _ in range(2):
        jb.add_event(np.full((N_ROWS, N_PHI), 700), bank=0)
    start = jb.add_event(random_full(rng), bank=1)
    while jb.bench.cycle < start + 30:
        await RisingEdge(dut.clk_i)
    await jb.reset(cycles=3)
    jb.next_start = jb.bench.cycle + 1
    for i in range(4):
        jb.add_event(random_physics(rng) if i % 2 else lone_towers(), bank=i % 2)
    await jb.drain()
    jb.finish()


# FORWARD ROWS AND SEED ROWS
@cocotb.test()
async def test_forward_rows(dut):
    """Jets in every forward row, clusters that straddle both central-forward boundaries and phi 0 at once,
    and equal towers across each boundary under the tie rule."""
    jb = await start_bench(dut, seeds=(1, 5))
    events = [forward_rows_event(0), forward_rows_event(1), boundary_ties()]
    events += [boundary_wrap_event(offset) for offset in (-1, 0, 1, 2)]
    for i, et in enumerate(events):
        jb.add_event(et, bank=i % 2)
    await jb.drain()
    missing = sorted(set(FORWARD_ROWS) - jb.rows_with_jets)
    assert not missing, f"test: no jet expected in forward rows {missing}"
    jb.finish()


SEED_ROW_RANGES = [
    (0, ROW_LAST),                                                   # reset values
    (ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST),                           # the rows of version 1.1
    (ROW_CENTRAL_FIRST - 1, ROW_CENTRAL_FIRST), (ROW_CENTRAL_LAST, ROW_CENTRAL_LAST + 1),
    (ROW_CENTRAL_FIRST, ROW_CENTRAL_FIRST), (ROW_CENTRAL_FIRST - 1, ROW_CENTRAL_FIRST - 1),
    (ROW_CENTRAL_LAST, ROW_CENTRAL_LAST), (ROW_CENTRAL_LAST + 1, ROW_CENTRAL_LAST + 1),
    (0, 0), (ROW_LAST, ROW_LAST), (0, ROW_CENTRAL_FIRST - 1), (ROW_CENTRAL_LAST + 1, ROW_LAST),
    (ROW_CENTRAL_FIRST + 1, ROW_CENTRAL_LAST - 1),
    (31, 30), (ROW_LAST, 0), (ROW_CENTRAL_LAST + 1, ROW_CENTRAL_FIRST - 1),   # min above max: no jet
]


@cocotb.test()
async def test_seed_rows(dut):
    """SEED_ROW_MIN and SEED_ROW_MAX at their reset values, at single rows, at both sides of each
    boundary and with the minimum above the maximum, on events with a local maximum in every row and
    on physics-like events. Each event uses its own bank while the other bank is rewritten."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(1, 1))
    ranges = list(SEED_ROW_RANGES)
    if LONG:
        ranges += [tuple(int(x) for x in rng.integers(0, N_ROWS, 2)) for _ in range(60)]
        ranges += [(row, row) for row in range(N_ROWS)]
    plan = [(low, high, every_row_event()) for low, high in ranges]
    plan += [(low, high, random_physics(rng)) for low, high in ranges[:6]]
    bank = 0
    jb.set_rows(bank, *plan[0][:2])
    for index, (low, high, et) in enumerate(plan):
        start = jb.add_event(et, bank=bank)
        while jb.bench.cycle < start + 20:
            await RisingEdge(dut.clk_i)
        if index + 1 < len(plan):
            bank = 1 - bank
            jb.set_rows(bank, *plan[index + 1][:2])
    await jb.drain()
    assert jb.rows_with_jets == set(range(N_ROWS)), "test: not every row declared a jet"
    jb.finish()


@cocotb.test()
async def test_flush_back_to_back(dut):
    """Events exactly 81 clocks apart whose last rows and the next event's first rows are full: the
    window flush of one event never reaches the first rows of the next, with and without a seed-row range
    at the edges."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(1, 1))
    count = 24 if LONG else 8
    for k in range(count):
        et = random_physics(rng) if k % 3 == 2 else empty()
        edge = 1023 - 100 * (k % 4)
        et[ROW_LAST - 7:, :] = np.maximum(et[ROW_LAST - 7:, :], rng.integers(0, edge, size=(8, N_PHI), endpoint=True))
        et[:8, :] = np.maximum(et[:8, :], rng.integers(0, edge, size=(8, N_PHI), endpoint=True))
        if k % 2:
            blob(et, 0, 10 * k, 900)
            blob(et, ROW_LAST, 10 * k + 35, 900)
        bank = k % 2
        low, high = [(0, ROW_LAST), (0, 7), (ROW_LAST - 7, ROW_LAST), (0, 0)][k % 4]
        jb.banks[bank].seed_row_min, jb.banks[bank].seed_row_max = low, high
        jb.apply()
        start = jb.add_event(et, bank=bank)
        while jb.bench.cycle < start + 20:
            await RisingEdge(dut.clk_i)
    await jb.drain()
    jb.finish()


# PILE-UP BY RHO
RHO_ROWS = list(range(3, 9)) + list(range(55, 61))
ONE = 1 << 12


def rho_rows_event():
    """A lone tower centred on each of rows 3 to 8 and 55 to 60, 6 phi apart, each with its own ET."""
    et = empty()
    for k, row in enumerate(RHO_ROWS):
        et[row, 6 * k] = 200 + 7 * k
    return et


def area_for(term, rho):
    """Smallest area whose term at RHO is the given term."""
    area = -(-(term << 18) // rho)
    assert rho_term(rho, area) == term and area <= AREA_MAX
    return area


def rho_mode(bank, mode, areas=None):
    bank.pu_mode = mode
    if areas is not None:
        bank.rho_jet_area = list(areas)


def random_areas(rng):
    kinds = rng.integers(0, 4, size=N_ROWS)
    return [int(x) for x in np.where(kinds == 0, 0, np.where(kinds == 1, 0x1440, np.where(
        kinds == 2, rng.integers(0, AREA_MAX + 1, size=N_ROWS), AREA_MAX)))]


@cocotb.test()
async def test_rho_terms_per_row(dut):
    """PU_MODE 1 with an area per row: jets on rows 3 to 8 and 55 to 60, each row with its own area, term
    above S (no jet), term equal to S (no jet), S - 1 (jet of ET 1), below S, zero, and the largest term."""
    jb = await start_bench(dut, seeds=(1, 1))
    et = rho_rows_event()
    sums = [int(et[row, 6 * k]) for k, row in enumerate(RHO_ROWS)]
    cases = ["above", "equal", "one", "half", "zero", "max"]
    for shift in range(len(cases)):
        for bank in (0, 1):
            rho = ONE if bank == 0 else 0x2A7B
            areas = [0] * N_ROWS
            for k, row in enumerate(RHO_ROWS):
                case = cases[(k + shift) % len(cases)]
                term = {"above": sums[k] + 1, "equal": sums[k], "one": sums[k] - 1, "half": sums[k] // 2,
                        "zero": 0, "max": None}[case]
                areas[row] = AREA_MAX if term is None else area_for(term, rho)
            rho_mode(jb.banks[bank], 1, areas)
            jb.apply()
            start = jb.add_event(et, bank=bank, rho=rho)
            got = {c.row: c.et for c in jb.last_model.candidates}
            for k, row in enumerate(RHO_ROWS):
                case = cases[(k + shift) % len(cases)]
                want = {"above": None, "equal": None, "one": 1, "half": sums[k] - sums[k] // 2,
                        "zero": sums[k], "max": None}[case]
                assert got.get(row) == want, f"test: row {row} case {case}: model jet {got.get(row)}, planned {want}"
            # the next event rewrites the other bank only
            while jb.bench.cycle < start + 20:
                await RisingEdge(dut.clk_i)
    # largest RHO and area on a full saturated window: term 15,359 below S
    await jb.drain()
    jb.next_start = jb.bench.cycle + 3
    for bank in (0, 1):
        rho_mode(jb.banks[bank], 1, [AREA_MAX] * N_ROWS)
    jb.apply()
    jb.add_event(full_window(1023), bank=0, rho=RHO_MAX)
    found = jb.last_model
    assert [(c.et, c.sat) for c in found.candidates] == [(int(found.sum[c.row, c.phi]) - 15359, True)
                                                         for c in found.candidates] != [], "test: full window"
    jb.add_event(full_window(1022, 0, 71), bank=1, rho=RHO_MAX)
    await jb.drain()
    jb.finish()


@cocotb.test()
async def test_rho_banks_and_modes(dut):
    """The banks in different modes on the same events, the mode and areas of the idle bank rewritten while
    the other streams, and events in PU_MODE 0 whose RHO must not matter."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(2, 2))
    rho_mode(jb.banks[0], 1, random_areas(rng))
    rho_mode(jb.banks[1], 0, random_areas(rng))
    jb.apply()
    count = 8 if LONG else 4
    for k in range(count):
        et = random_physics(rng)
        rho = int(rng.choice([0, ONE, int(rng.integers(0, RHO_MAX + 1)), RHO_MAX]))
        for bank in (0, 1):
            start = jb.add_event(et, bank=bank, rho=rho, good=int(rng.integers(0, N_GOOD + 1)))
            while jb.bench.cycle < start + 20:
                await RisingEdge(dut.clk_i)
            # bank 0 in PU_MODE 1 for the first half, bank 1 for the second
            other = 1 - bank
            late = k + (other == 0) >= count // 2
            rho_mode(jb.banks[other], int(late) if other else int(not late), random_areas(rng))
            jb.apply()
    await jb.drain()
    assert jb.mode_jets[0] > 0 and jb.mode_jets[1] > 0, f"test: jets per mode {jb.mode_jets}"
    jb.finish()


@cocotb.test()
async def test_rho_back_to_back(dut):
    """Events exactly 81 clocks apart with alternating RHO, each using its own, with junk on rho_i between
    the pulses."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(1, 1))
    jb.rho_idle = RHO_T.pack({"valid": 0, "tag": tag(1234, 0xBEEF, 1), "rho": RHO_MAX, "good": 63})
    areas = [0x1440 + 0x40 * (row % 5) for row in range(N_ROWS)]
    for bank in (0, 1):
        rho_mode(jb.banks[bank], 1, areas)
    jb.apply()
    values = [ONE // 4, 3 * ONE]
    count = 24 if LONG else 8
    differ = 0
    for k in range(count):
        et = random_physics(rng) if k % 2 else rho_rows_event()
        jb.add_event(et, bank=(k // 2) % 2, rho=values[k % 2])
        other = jets.find_jets_settings(*from_et(et), jb.banks[(k // 2) % 2], values[1 - k % 2])
        differ += other.candidates != jb.last_model.candidates
    await jb.drain()
    assert differ == count, f"test: only {differ} of {count} events tell the two RHO values apart"
    jb.finish()


@cocotb.test()
async def test_rho_random(dut):
    """Random events in random modes, areas, RHO and G, with gaps between some events."""
    rng = seed_rng()
    jb = await start_bench(dut, seeds=(int(rng.integers(1, 40)), int(rng.integers(0, 400))), budget=2000000)
    n_events = 120 if LONG else 12
    kinds = [random_full, random_physics, random_sparse_ties, rho_rows_event]
    jb.rho_idle = int(rng.integers(0, 1 << RHO_T.width)) & ~(1 << (RHO_T.width - 1))
    for i in range(n_events):
        bank = int(rng.integers(0, 2))
        rho_mode(jb.banks[bank], int(rng.random() < 0.75), random_areas(rng))
        jb.apply()
        start = None
        if rng.random() < 0.2 and jb.next_start is not None:
            start = jb.next_start + int(rng.integers(1, 40))
        kind = kinds[i % len(kinds)]
        rho = int(rng.choice([0, ONE, RHO_MAX, int(rng.integers(0, RHO_MAX + 1))]))
        start = jb.add_event(kind() if kind is rho_rows_event else kind(rng), bank=bank, start=start, rho=rho,
                             good=int(rng.integers(0, N_GOOD + 1)))
        while jb.bench.cycle < start + N_ROWS + LATENCY + 2:
            await RisingEdge(dut.clk_i)
        jb.next_start = max(jb.next_start, jb.bench.cycle + 3)
    await jb.drain()
    jb.finish()
