import os
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import vytb  # noqa: F401  (puts the model on the path)
from vymodel import clusters, jets
from vymodel.rho import rho_term
from vymodel.settings import SETTINGS_W, Settings
from vytb import svpack
from vytb.svpack import pack_unit_banks
from vytb.clock import start_clock, watchdog
from vytb.rowstream import EVENT_CLKS, RowBench, tag
from backtb import N_ROWS, ROW_LAST, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST, FORWARD_ROWS, row_ctl

PKG = svpack.package()
N_PHI = PKG.params["N_PHI"]
N_SLOTS = PKG.params["N_CLUS_SLOTS"]
N_ETA_BINS = PKG.params["N_ETA_BINS"]
N_ISO_BINS = PKG.params["N_ISO_ET_BINS"]
LAT_CLUSTER = PKG.params["LAT_CLUSTER"]
LAT_WSUM = PKG.params["LAT_WSUM"]
CTOWER_ROW = PKG["ctower_row_t"]
SLOT = PKG["clus_slot_t"]
SLOT_WORDS = svpack.Array(N_SLOTS, svpack.Logic(SLOT.width))
WSUM_ROW = svpack.Array(N_PHI, svpack.Logic(PKG.params["WIN_SUM_W"]))
ROW_CTL = PKG["row_ctl_t"]
TBL_REQ = PKG["tbl_req_t"]
TBL_RSP = PKG["tbl_rsp_t"]
THR_ALL = 0xFFFF
EG, TAU = 0, 1
RHO_T = PKG["rho_t"]
# RHO of an event pulses at its phase 82, 4 clocks after its row 0 enters at phase 78
RHO_AFTER_ROW0 = PKG.params["PHASE_RHO"] - PKG.params["PHASE_COND_ROW0"]
RHO_MAX = 15 << 12
AREA_MAX = 0xFFFF
TERM_MAX = 15359
N_GOOD = 36
KIND_NAMES = ("e/gamma", "tau")
LONG = vytb.long_run()

# A write acknowledged at cycle k reaches, in the chip, only events whose row 0
# enters this unit at k + 4 or later (ready, release, conditioner). Earlier
# events may see it from any row on.
SEEN_AFTER_ACK = 4


def seed_rng(stream=0):
    return np.random.default_rng(int(os.environ.get("SEED", "1")) * 15485863 + 101 * stream + 7)


def iso_addr(kind, eta_bin, et_bin):
    return (kind << 8) | (eta_bin << 4) | et_bin


# MODEL
def fresh_tables():
    return np.full((2, N_ETA_BINS, N_ISO_BINS), THR_ALL, dtype=np.int64)


def window_sums(et):
    """9x9 sums of every centre, as the jet finder passes them on."""
    return jets.find_jets(et, et == 1023, 0).sum


def model_event(event, tables):
    return clusters.find_candidates_settings(event.et, event.sat, event.em, event.settings, tables[EG], tables[TAU],
                                             event.rho, wsum=event.wsum)


def model_words(result):
    """Packed slot words of every row of both kinds: words[kind][row][slot]."""
    out = []
    for rows in (result.eg_slots, result.tau_slots):
        out.append([[clusters.slot_word(slot) for slot in row] for row in rows])
    return out


# STIMULUS PLANNING
def box(et, c, p, half):
    """Sum over rows c-half..c+half and phi p-half..p+half, phi wrapped, rows outside zero."""
    total = 0
    for r in range(c - half, c + half + 1):
        if 0 <= r < N_ROWS:
            for q in range(p - half, p + half + 1):
                total += int(et[r, q % N_PHI])
    return total


def eg_sums(et, c, p):
    """Raw e/gamma ET and isolation sum of a seed, for placing thresholds."""
    edges = [int(et[r, q % N_PHI]) for r, q in ((c - 1, p), (c + 1, p), (c, p - 1), (c, p + 1))
             if 0 <= r < N_ROWS]
    et_sum = int(et[c, p]) + max(edges)
    return et_sum, box(et, c, p, 2) - et_sum


def tau_sums(et, c, p):
    et_sum = box(et, c, p, 1)
    return et_sum, box(et, c, p, 4) - et_sum


def field_of(et_sum, saturated):
    return PKG.params["CLUS_ET_FULL"] if saturated else et_sum


def empty():
    return np.zeros((N_ROWS, N_PHI), dtype=np.int64)


def ring_fill(et, c, p, inner, outer, total):
    """Spread total over the towers with inner < max(|dr|, |dp|) <= outer, at most 1,022 each."""
    spots = [(c + dr, (p + dp) % N_PHI) for dr in range(-outer, outer + 1) for dp in range(-outer, outer + 1)
             if max(abs(dr), abs(dp)) > inner and 0 <= c + dr < N_ROWS]
    base, extra = divmod(total, len(spots))
    assert base + (extra > 0) <= 1022, f"{total} does not fit {len(spots)} towers"
    for k, (r, q) in enumerate(spots):
        et[r, q] = base + (k < extra)


# BENCH
@dataclass
class Event:
    name: str
    start: int
    bank: int
    settings: Settings
    et: np.ndarray
    sat: np.ndarray
    em: np.ndarray
    wsum: np.ndarray
    tag: dict
    outputs: dict = field(default_factory=dict)   # row -> (eg words, tau words)
    judged: bool = False
    rho: int = 0


@dataclass
class Write:
    ack: int
    kind: int
    eta_bin: int
    et_bin: int
    value: int


class ClusterBench:
    def __init__(self, dut):
        self.dut = dut
        assert SETTINGS_W == PKG["settings_t"].width, \
            f"model settings are {SETTINGS_W} bits, settings_t is {PKG['settings_t'].width}"
        start_clock(dut.clk_i)
        self.bench = RowBench(dut, dut.clk_i, {"row_towers_i": CTOWER_ROW},
                              {"eg_slots_o": SLOT_WORDS, "tau_slots_o": SLOT_WORDS}, LAT_CLUSTER, dut._log)
        self.bench.hooks.append(self.drive_wsum)
        self.bench.observers.append(self.observe)
        self.banks = [Settings.default(), Settings.default()]
        self.wsum_at = {}           # cycle -> (ctl, packed sums)
        self.wsum_idle = 0
        self.wsum_ctl_idle = 0
        self.events = []
        self.writes = []            # acknowledged writes since the last reset
        self.tables = fresh_tables()
        self.port_busy = False
        self.event_num = 0
        self.bcid = 300
        self.next_start = None
        self.last_start = None
        self.stats = {"rows": 0, "events": 0, "eg": 0, "tau": 0, "eg_iso": 0, "tau_iso": 0, "eg_sat": 0,
                      "tau_sat": 0, "reads": 0, "writes": 0, "split_events": 0, "forward_rows": 0}
        self.splits = []
        self.rho_at = {}            # cycle -> packed rho_t
        self.rho_idle = 0
        self.bench.hooks.append(self.drive_rho)
        dut.iso_req_i.value = 0
        dut.rho_i.value = 0
        self.apply_settings()

    # settings and streams
    def apply_settings(self):
        self.dut.settings_i.value = pack_unit_banks("cluster_settings_t", *self.banks)

    def drive_rho(self, cycle):
        self.dut.rho_i.value = self.rho_at.pop(cycle, self.rho_idle)

    def drive_wsum(self, cycle):
        entry = self.wsum_at.pop(cycle, None)
        if entry is None:
            self.dut.wsum_ctl_i.value = self.wsum_ctl_idle
            self.dut.wsum_i.value = self.wsum_idle
        else:
            self.dut.wsum_ctl_i.value = ROW_CTL.pack(entry[0])
            self.dut.wsum_i.value = entry[1]

    def add_event(self, et, em, bank=0, start=None, name="event", rho=0, good=N_GOOD):
        et = np.asarray(et, dtype=np.int64)
        assert et.shape == (N_ROWS, N_PHI) and et.min() >= 0 and et.max() <= 1023
        em = np.asarray(em, dtype=bool)
        if start is None:
            # after writes the event starts late enough to see them whole
            start = max(self.next_start or 0, self.bench.cycle + SEEN_AFTER_ACK + 1)
        assert start > self.bench.cycle, "event starts in the past"
        if self.last_start is not None:
            assert start >= self.last_start + EVENT_CLKS, "events closer than 81 clocks"
        self.last_start = start
        event_tag = tag(self.bcid, self.event_num & 0xFFFF, bank)
        event = Event(name, start, bank, self.banks[bank].copy(), et, et == 1023, em, window_sums(et), event_tag,
                      rho=rho)
        self.rho_at[start + RHO_AFTER_ROW0] = RHO_T.pack({"valid": 1, "tag": event_tag, "rho": rho, "good": good})
        for row in range(N_ROWS):
            ctl = row_ctl(row, event_tag)
            towers = [{"em": int(em[row, p]), "sat": int(et[row, p] == 1023), "et": int(et[row, p])}
                      for p in range(N_PHI)]
            self.bench.add_row(start + row, ctl, {"row_towers_i": CTOWER_ROW.pack(towers)}, (event, row),
                               self.record)
            self.wsum_at[start + row + LAT_WSUM] = (ctl, WSUM_ROW.pack([int(x) for x in event.wsum[row]]))
        self.events.append(event)
        self.event_num += 1
        self.bcid = (self.bcid + 9) % 3564
        self.next_start = start + EVENT_CLKS
        return event

    @staticmethod
    def record(ctl, outputs, expected):
        event, row = expected
        event.outputs[row] = (outputs["eg_slots_o"], outputs["tau_slots_o"])
        return []

    # table port
    async def access(self, addr, write=False, wdata=0, limit=200):
        """One request held until its ack; returns (read data, ack cycle)."""
        assert not self.port_busy, "two requests at once"
        self.port_busy = True
        dut = self.dut
        dut.iso_req_i.value = TBL_REQ.pack({"req": 1, "write": int(write), "addr": addr, "wdata": wdata})
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            value = dut.iso_rsp_o.value
            if not value.is_resolvable:
                self.bench.error(f"cycle {self.bench.cycle}: iso_rsp_o not known")
                continue
            rsp = TBL_RSP.unpack(int(value))
            if rsp["ack"]:
                ack = self.bench.cycle
                break
        else:
            self.port_busy = False
            raise AssertionError(f"no ack for isolation table address {addr:#x} in {limit} clocks")
        await RisingEdge(dut.clk_i)
        dut.iso_req_i.value = 0
        await ReadOnly()
        value = dut.iso_rsp_o.value
        if not value.is_resolvable or TBL_RSP.unpack(int(value))["ack"]:
            self.bench.error(f"cycle {self.bench.cycle}: ack longer than one clock ({value})")
        await RisingEdge(dut.clk_i)
        self.port_busy = False
        return rsp["rdata"], ack

    async def write(self, kind, eta_bin, et_bin, value, junk=0):
        _, ack = await self.access(iso_addr(kind, eta_bin, et_bin), True, (junk << 16) | value)
        self.writes.append(Write(ack, kind, eta_bin, et_bin, value))
        self.tables[kind, eta_bin, et_bin] = value
        self.stats["writes"] += 1
        return ack

    async def read(self, kind, eta_bin, et_bin):
        data, ack = await self.access(iso_addr(kind, eta_bin, et_bin))
        want = int(self.tables[kind, eta_bin, et_bin])
        if data != want:
            self.bench.error(f"read {KIND_NAMES[kind]} table ({eta_bin}, {et_bin}): {data:#x}, last written {want:#x}")
        self.stats["reads"] += 1
        return data

    async def program(self, kind, entries):
        """entries: {(eta bin, ET bin): threshold}"""
        for (eta_bin, et_bin), value in entries.items():
            await self.write(kind, eta_bin, et_bin, value)

    # judging
    def tables_after(self, writes):
        tables = fresh_tables()
        for w in writes:
            tables[w.kind, w.eta_bin, w.et_bin] = w.value
        return tables

    def observe(self, cycle):
        for event in self.events:
            if not event.judged and cycle > event.start + N_ROWS - 1 + LAT_CLUSTER + 1:
                self.judge(event)

    def judge(self, event):
        event.judged = True
        last = event.start + N_ROWS - 1 + LAT_CLUSTER
        before = [w for w in self.writes if w.ack <= event.start - SEEN_AFTER_ACK]
        during = [w for w in self.writes if event.start - SEEN_AFTER_ACK < w.ack <= last]
        states = []
        for j in range(len(during) + 1):
            states.append(model_words(model_event(event, self.tables_after(before + during[:j]))))
        label = f"{event.name} event {event.tag['event_num']} bank {event.bank}"
        current = 0
        split = None
        for row in range(N_ROWS):
            if row not in event.outputs:
                self.bench.error(f"{label} row {row}: no output row")
                continue
            got = event.outputs[row]
            if row in FORWARD_ROWS:
                kept = [(KIND_NAMES[kind], slot) for kind in (EG, TAU) for slot in range(N_SLOTS)
                        if SLOT.unpack(got[kind][slot])["valid"]]
                if kept:
                    self.bench.error(f"{label} forward row {row}: candidates in slots {kept[:4]}")
                self.stats["forward_rows"] += 1
            matches = [j for j in range(len(states)) if all(got[k] == states[j][k][row] for k in (EG, TAU))]
            later = [j for j in matches if j >= current]
            if later:
                if later[0] > current and split is None:
                    split = row
                current = later[0]
                self.count(got)
                continue
            if matches:
                self.bench.error(f"{label} row {row}: matches only table states {matches}, "
                                 f"an earlier row saw state {current} (writes out of order)")
                continue
            for kind in (EG, TAU):
                for slot in range(N_SLOTS):
                    exp = states[current][kind][row][slot]
                    if got[kind][slot] != exp:
                        seen_in = [j for j in range(len(states)) if states[j][kind][row][slot] == got[kind][slot]]
                        self.bench.error(f"{label} row {row} {KIND_NAMES[kind]} slot {slot}: "
                                         f"{SLOT.unpack(got[kind][slot])}, model {SLOT.unpack(exp)}"
                                         + (f" (table states {seen_in} give it)" if seen_in else ""))
        self.stats["events"] += 1
        self.stats["rows"] += len(event.outputs)
        if during:
            self.stats["split_events"] += 1
            self.splits.append((event.name, [w.ack - event.start for w in during], split, current))

    def count(self, got):
        for kind, name in ((EG, "eg"), (TAU, "tau")):
            for word in got[kind]:
                slot = SLOT.unpack(word)
                if slot["valid"]:
                    self.stats[name] += 1
                    self.stats[name + "_iso"] += slot["iso"]
                    self.stats[name + "_sat"] += slot["sat"]

    # control
    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        self.bench.in_reset = True
        self.bench.clear()
        self.wsum_at.clear()
        self.rho_at.clear()
        for event in self.events:
            if not event.judged:
                if len(event.outputs) == N_ROWS:
                    self.judge(event)
                event.judged = True
        self.writes.clear()
        self.tables = fresh_tables()
        dut.row_ctl_i.value = 0
        dut.wsum_ctl_i.value = 0
        dut.iso_req_i.value = 0
        dut.rho_i.value = 0
        await Timer(1, unit="ns")
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1
        self.bench.in_reset = False
        self.next_start = None
        self.last_start = None
        await RisingEdge(dut.clk_i)

    async def wait_until(self, cycle):
        while self.bench.cycle < cycle:
            await RisingEdge(self.dut.clk_i)

    async def drain(self):
        last = max((e.start for e in self.events), default=self.bench.cycle)
        await self.wait_until(last + N_ROWS + LAT_CLUSTER + 4)

    async def finish(self):
        await self.drain()
        self.bench.running = False
        for event in self.events:
            if not event.judged:
                self.judge(event)
        log = self.dut._log
        log.info(f"checked: {self.stats}")
        for name, acks, split, state in self.splits:
            log.info(f"{name}: writes acknowledged at {acks} clocks from row 0, first row with a new state "
                     f"{split}, final state {state}")
        assert not self.bench.expected or min(self.bench.expected) > self.bench.cycle, "rows not seen"
        assert self.bench.errors == 0, f"{self.bench.errors} mismatches"


async def start_bench(dut, budget=400000):
    cb = ClusterBench(dut)
    cocotb.start_soon(watchdog(dut.clk_i, budget, "cluster test"))
    cocotb.start_soon(cb.bench.run())
    await cb.reset()
    return cb


# EVENT SHAPES
def em_all(value=True):
    return np.full((N_ROWS, N_PHI), value, dtype=bool)


def lone_seeds():
    et = empty()
    for (r, p, e) in ((0, 0, 17), (0, 40, 1), (55, 71, 1022), (55, 20, 300), (30, 10, 1023), (12, 35, 2),
                      (ROW_CENTRAL_FIRST, 60, 40), (ROW_CENTRAL_LAST, 5, 41), (ROW_LAST, 30, 500)):
        et[r, p] = e
    et[55, 21] = 299
    et[0, 41] = 1
    return et


def equal_neighbours():
    """Pairs of equal towers in each of the 8 directions, and an equal plateau."""
    et = empty()
    offsets = [(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1)]
    spots = [(r, p) for r in (6, 20, 34, 48) for p in (8, 44)]
    for (dr, dp), (r, p) in zip(offsets, spots):
        et[r, p] = 250
        et[r + dr, (p + dp) % N_PHI] = 250
        et[r, (p + 10) % N_PHI] = 90
        et[r + dr, (p + 10 + dp) % N_PHI] = 90
        et[r + 2, (p + 20) % N_PHI] = 60
    et[40:43, 60:63] = 77
    et[14, 24:30] = 33
    return et


def straddle_phi0():
    et = empty()
    for (c, p) in ((25, 0), (40, 71), (10, 1)):
        for dr in range(-4, 5):
            for dp in range(-4, 5):
                if 0 <= c + dr < N_ROWS:
                    et[c + dr, (p + dp) % N_PHI] = max(0, 300 - 30 * (abs(dr) + abs(dp)) - 7 * (dp < 0))
        et[c, p] += 11
    et[50, 71] = 500
    et[50, 0] = 500
    return et


def eta_edges():
    et = empty()
    for (c, p) in ((0, 5), (1, 20), (2, 35), (3, 50), (ROW_LAST - 3, 5), (ROW_LAST - 2, 20), (ROW_LAST - 1, 35),
                   (ROW_LAST, 50), (ROW_CENTRAL_FIRST + 1, 65), (ROW_CENTRAL_LAST - 1, 65)):
        for dr in range(-4, 5):
            for dp in range(-4, 5):
                if 0 <= c + dr < N_ROWS:
                    et[c + dr, (p + dp) % N_PHI] = 200 - 12 * max(abs(dr), abs(dp)) - (dr + dp) % 3
        et[c, p] += 9
    return et


def full_rows():
    """36 seeds in a row at even phi, 36 at odd phi, and a row of seeds on both sides of the edges."""
    et = empty()
    et[10, 0::2] = 500
    et[10, 1::2] = 100
    et[30, 1::2] = np.arange(36) * 20 + 100
    et[30, 0::2] = 50
    et[55, 0::2] = 1023
    et[55, 1::2] = 1022
    et[ROW_CENTRAL_LAST, 1::2] = 900
    et[ROW_CENTRAL_FIRST, 0::2] = 600
    et[0, 1::2] = 7
    return et


def random_physics(rng):
    et = rng.integers(0, 12, size=(N_ROWS, N_PHI))
    for _ in range(rng.integers(1, 20)):
        r, p = rng.integers(0, N_ROWS), rng.integers(0, N_PHI)
        peak = rng.integers(20, 1024)
        width = rng.uniform(0.4, 2.0)
        for dr in range(-4, 5):
            for dp in range(-4, 5):
                if 0 <= r + dr < N_ROWS:
                    et[r + dr, (p + dp) % N_PHI] += int(peak * np.exp(-(dr * dr + dp * dp) / (2 * width ** 2)))
    if rng.random() < 0.3:
        et[rng.integers(0, N_ROWS, 3), rng.integers(0, N_PHI, 3)] = 1023
    return np.minimum(et, 1023)


def random_full(rng):
    return rng.integers(0, 1023, size=(N_ROWS, N_PHI), endpoint=True)


def random_ties(rng):
    return rng.choice([0, 0, 0, 4, 4, 9, 1023], size=(N_ROWS, N_PHI), p=[0.3, 0.2, 0.1, 0.15, 0.1, 0.1, 0.05])


def random_high(rng):
    """Towers near the top of the range, which give tau isolation sums above 65,535."""
    et = rng.integers(850, 1023, size=(N_ROWS, N_PHI))
    et[rng.random((N_ROWS, N_PHI)) < 0.01] = 1023
    return et


def random_em(rng, rate):
    return rng.random((N_ROWS, N_PHI)) < rate


def random_table(rng, kind):
    """Thresholds around the sums of the random shapes."""
    top = 25000 if kind == EG else 75000
    table = np.empty((N_ETA_BINS, N_ISO_BINS), dtype=np.int64)
    for e in range(N_ETA_BINS):
        for b in range(N_ISO_BINS):
            pick = rng.random()
            if pick < 0.1:
                table[e, b] = THR_ALL
            elif pick < 0.15:
                table[e, b] = rng.choice([0, 65534, 1])
            elif pick < 0.6:
                table[e, b] = rng.integers(0, 2000)
            else:
                table[e, b] = rng.integers(0, min(top, THR_ALL))
    return table


def random_bank(rng):
    s = Settings.default()
    s.eg_seed_threshold = int(rng.choice([0, 1, rng.integers(0, 60), rng.integers(0, 1024), 1023]))
    s.tau_seed_threshold = int(rng.choice([0, 1, rng.integers(0, 60), rng.integers(0, 1024), 1023]))
    s.calib_bin = [int(x) for x in rng.integers(0, N_ETA_BINS, size=N_ROWS)]
    return s


async def program_table(cb, kind, table):
    for e in range(N_ETA_BINS):
        for b in range(N_ISO_BINS):
            if table[e, b] != cb.tables[kind, e, b]:
                await cb.write(kind, e, b, int(table[e, b]))


# TESTS
@cocotb.test()
async def test_geometry(dut):
    """Lone seeds, ties in every direction, phi wrap, eta edges, 36 seeds in a row, em on and off."""
    cb = await start_bench(dut)
    rng = seed_rng(1)
    cb.banks[1].eg_seed_threshold = 100
    cb.banks[1].tau_seed_threshold = 300
    cb.banks[1].calib_bin = [(r * 7) % N_ETA_BINS for r in range(N_ROWS)]
    cb.apply_settings()
    shapes = [("lone seeds", lone_seeds()), ("equal neighbours", equal_neighbours()),
              ("straddle phi 0", straddle_phi0()), ("eta edges", eta_edges()), ("36 seeds", full_rows())]
    for bank in (0, 1):
        for name, et in shapes:
            cb.add_event(et, em_all(), bank=bank, name=name)
    # em only on the seeds, then only off the seeds
    for name, et in shapes[:3]:
        seeds = et == et.max()
        cb.add_event(et, ~seeds, bank=0, name=name + ", em off the highest towers")
        cb.add_event(et, random_em(rng, 0.5), bank=0, name=name + ", em at random")
    cb.add_event(full_rows(), np.tile(np.arange(N_PHI) % 4 < 2, (N_ROWS, 1)), name="36 seeds, em every other")
    await cb.finish()
    assert cb.stats["eg"] > 0 and cb.stats["tau"] > 0


@cocotb.test()
async def test_seed_thresholds(dut):
    """Seeds at, below and above each seed threshold, in both banks at once."""
    cb = await start_bench(dut)
    et = empty()
    values = [1, 2, 99, 100, 101, 299, 300, 301, 1022, 1023]
    for k, v in enumerate(values):
        for j in range(4):
            et[3 + 5 * k, 4 + 18 * j + k % 3] = v
    for (eg_thr, tau_thr) in ((100, 300), (300, 100), (0, 0), (1, 1023), (1023, 1), (1022, 1023)):
        cb.banks[0].eg_seed_threshold, cb.banks[0].tau_seed_threshold = eg_thr, tau_thr
        cb.banks[1].eg_seed_threshold, cb.banks[1].tau_seed_threshold = tau_thr, eg_thr
        cb.apply_settings()
        for bank in (0, 1):
            cb.add_event(et, em_all(), bank=bank, name=f"thresholds {eg_thr}/{tau_thr}")
        await cb.drain()
    await cb.finish()


def planned_threshold(iso, passes):
    return min(iso, THR_ALL) if passes else min(iso - 1, THR_ALL - 1)


def check_plans(cb, event, plans, passes):
    """The model must give the planned isolation flags, or the stimulus missed its edge."""
    words = model_words(model_event(event, cb.tables))
    for (kind, c, p, *_), want in zip(plans, passes):
        slot = SLOT.unpack(words[kind][c][p // 2])
        assert slot["valid"] and slot["phi"] == p and slot["iso"] == int(want), \
            f"{event.name}: planned {KIND_NAMES[kind]} candidate ({c}, {p}) iso {want}, model slot {slot}"


def isolation_plans():
    """Electrons, saturated seeds and taus with isolation sums around 65,535, each on its own table entry."""
    et = empty()
    bins = Settings.default().calib_bin
    specs = []  # (kind, row, phi, saturated)
    # electrons: seed, one edge neighbour and a quiet 5x5
    for k, (c, p) in enumerate(((5, 10), (12, 30), (19, 50), (26, 10))):
        et[c, p] = 300 + 40 * k
        et[c, p + 1] = 120
        et[c + 1, p - 1] = 30
        et[c - 2, p + 2] = 25 + k
        et[c + 2, p - 2] = 9
        specs.append((EG, c, p, False))
    # saturated seeds, alone and with a saturated later neighbour in the 3x3
    for c, p, neighbour in ((34, 20, False), (41, 20, False), (37, 55, True), (48, 55, True)):
        et[c, p] = 1023
        if neighbour:
            et[c + 1, p] = 1023
        et[c - 2, p - 2] = 40
        et[c + 3, p + 3] = 70
        et[c - 4, p + 4] = 11
        specs += [(EG, c, p, True), (TAU, c, p, True)]
    # taus with isolation sums around 65,535
    for c, p, total in ((10, 63, 65534), (28, 40, 65535), (20, 20, 65536), (44, 40, 73000)):
        et[c - 1:c + 2, p - 1:p + 2] = 1000
        et[c, p] = 1022
        ring_fill(et, c, p, 1, 4, total)
        specs.append((TAU, c, p, False))
    plans = []  # (kind, row, phi, raw isolation sum, table entry)
    for kind, c, p, saturated in specs:
        raw, iso = (eg_sums if kind == EG else tau_sums)(et, c, p)
        plans.append((kind, c, p, iso, (bins[c], int(clusters.iso_et_bin(field_of(raw, saturated))))))
    assert sorted(x[3] for x in plans if x[3] >= 65534) == [65534, 65535, 65536, 73000]
    for kind in (EG, TAU):
        keys = [entry for k, *_, entry in plans if k == kind]
        assert len(keys) == len(set(keys)), f"two {KIND_NAMES[kind]} plans share a table entry"
    return et, plans


@cocotb.test()
async def test_isolation_edges(dut):
    """Electrons and taus with thresholds at, below and above their sums, saturated and tau sums above 65,535."""
    cb = await start_bench(dut)
    et, plans = isolation_plans()

    # each candidate passes, then fails, with the threshold one step from its sum
    first = [k % 2 == 0 for k in range(len(plans))]
    for passes in (first, [not x for x in first]):
        for (kind, c, p, iso, entry), want in zip(plans, passes):
            await cb.program(kind, {entry: planned_threshold(iso, want)})
        event = cb.add_event(et, em_all(), name="isolation one step from the threshold")
        check_plans(cb, event, plans, passes)
        await cb.drain()
    # thresholds above the sums, and 65,534 and 65,535 on every tau entry
    for kind, c, p, iso, entry in plans:
        await cb.program(kind, {entry: min(iso + 1, THR_ALL)})
    event = cb.add_event(et, em_all(), name="isolation below the threshold")
    check_plans(cb, event, plans, [True] * len(plans))
    await cb.drain()
    for threshold in (65534, THR_ALL):
        await cb.program(TAU, {entry: threshold for kind, *_, entry in plans if kind == TAU})
        event = cb.add_event(et, em_all(), name=f"tau thresholds {threshold}")
        tau_plans = [x for x in plans if x[0] == TAU]
        check_plans(cb, event, tau_plans, [min(x[3], THR_ALL) <= threshold for x in tau_plans])
        await cb.drain()
    await cb.finish()


@cocotb.test()
async def test_iso_bins(dut):
    """ET fields on every isolation bin edge against a table that alternates by eta bin and ET bin."""
    cb = await start_bench(dut)
    rng = seed_rng(2)
    totals = sorted({v for m in range(3, 11) for v in ((1 << m) - 1, 1 << m, (3 << (m - 1)) - 1, 3 << (m - 1))}
                    | set(range(1, 9)) | {767, 768, 1022, 1023, 2044, 2045, 2046})
    # seeds 9 rows and 9 phi apart, each with one edge neighbour and one tower of 3 in its 5x5 outside the 3x3,
    # so both isolation sums are 3 and the flag tells the bin
    spots = [(c, p) for c in range(2, 54, 9) for p in range(3, 70, 9)]
    assert len(totals) <= len(spots)
    et = empty()
    for (c, p), total in zip(spots, totals):
        et[c, p] = (total + 1) // 2
        et[c, p + 1] = total // 2
        et[c + 1, p + 2] = 3
    for bank in (0, 1):
        cb.banks[bank].calib_bin = [int(x) for x in rng.integers(0, N_ETA_BINS, size=N_ROWS)]
    cb.apply_settings()
    for pattern in (0, 1):
        for kind in (EG, TAU):
            table = np.array([[2 + 5 * ((e + b + pattern) % 2) for b in range(N_ISO_BINS)]
                              for e in range(N_ETA_BINS)])
            await program_table(cb, kind, table)
        for bank in (0, 1):
            cb.add_event(et, em_all(), bank=bank, name=f"bin edges, pattern {pattern}")
        await cb.drain()
    await cb.finish()
    assert 0 < cb.stats["eg_iso"] < cb.stats["eg"] and 0 < cb.stats["tau_iso"] < cb.stats["tau"]


@cocotb.test()
async def test_table_access(dut):
    """Every entry reads 0xFFFF after reset, reads back the last write, upper write bits ignored."""
    cb = await start_bench(dut)
    rng = seed_rng(3)
    for kind in (EG, TAU):
        for e in range(N_ETA_BINS):
            for b in range(N_ISO_BINS):
                await cb.read(kind, e, b)
    for kind in (EG, TAU):
        for e in range(N_ETA_BINS):
            for b in range(N_ISO_BINS):
                await cb.write(kind, e, b, int(rng.integers(0, 1 << 16)), junk=int(rng.integers(0, 1 << 16)))
    for kind in (TAU, EG):
        for e in reversed(range(N_ETA_BINS)):
            for b in range(N_ISO_BINS):
                await cb.read(kind, e, b)
    # rewrites of one entry, with reads between and back to back
    for value in (0, 0xFFFF, 0x8000, 0x7FFF, 1):
        await cb.write(TAU, 15, 15, value)
        await cb.read(TAU, 15, 15)
        await cb.read(EG, 15, 15)
    cb.add_event(random_physics(rng), em_all(), name="after the table test")
    await cb.finish()


@cocotb.test()
async def test_writes_during_events(dut):
    """Table writes acknowledged at every part of a streaming event, one or several per event, both kinds."""
    cb = await start_bench(dut, budget=1500000)
    rng = seed_rng(4)
    for bank in (0, 1):
        cb.banks[bank] = random_bank(rng)
        cb.banks[bank].eg_seed_threshold = 5
        cb.banks[bank].tau_seed_threshold = 5
        cb.banks[bank].calib_bin = [0] * N_ROWS
    cb.apply_settings()
    # few eta bins and a shape with candidates in nearly every row, so a row-wise split shows
    offsets = list(range(-6, N_ROWS + LAT_CLUSTER + 2, 1 if LONG else 4))
    for k, offset in enumerate(offsets):
        et = random_physics(rng) if k % 2 else random_full(rng)
        em = random_em(rng, 0.8)
        event = cb.add_event(et, em, bank=k % 2, name=f"write at row {offset}")
        words = model_words(model_event(event, cb.tables))
        # flip the isolation of many candidates: entries in use go to 0 or all ones
        targets = []
        for kind in (EG, TAU):
            slots = [(r, SLOT.unpack(w)) for r in range(N_ROWS) for w in words[kind][r]]
            used = sorted({(event.settings.calib_bin[r], int(clusters.iso_et_bin(s["et"])))
                           for r, s in slots if s["valid"]})
            targets += [(kind, e, b) for e, b in used]
        rng.shuffle(targets)
        count = 1 if k % 3 else int(rng.integers(2, 5))
        await cb.wait_until(event.start + offset)
        for kind, e, b in targets[:count]:
            value = 0 if cb.tables[kind, e, b] == THR_ALL else THR_ALL
            await cb.write(kind, e, b, value)
        if targets:
            await cb.read(*targets[0])
        await cb.drain()
    await cb.finish()
    assert cb.stats["split_events"] > 0


@cocotb.test()
async def test_banks(dut):
    """Two banks with different thresholds and bins, the idle bank rewritten while the other streams."""
    cb = await start_bench(dut, budget=1000000)
    rng = seed_rng(5)
    cb.banks = [random_bank(rng), random_bank(rng)]
    cb.apply_settings()
    for kind in (EG, TAU):
        await program_table(cb, kind, random_table(rng, kind))
    for k in range(12 if LONG else 6):
        bank = k % 2
        event = cb.add_event(random_physics(rng), random_em(rng, 0.7), bank=bank, name="bank switch")
        await cb.wait_until(event.start + 20)
        cb.banks[1 - bank] = random_bank(rng)
        cb.apply_settings()
    await cb.finish()


@cocotb.test()
async def test_random(dut):
    """Random events back to back with random banks, tables and table writes between events."""
    rng = seed_rng(6)
    n_events = 160 if LONG else 14
    cb = await start_bench(dut, budget=200 * n_events + 200000)
    cb.banks = [random_bank(rng), random_bank(rng)]
    cb.apply_settings()
    cb.bench.idle_payload["row_towers_i"] = int(rng.integers(0, 1 << 62))
    cb.wsum_idle = int(rng.integers(0, 1 << 62))
    cb.wsum_ctl_idle = ROW_CTL.pack({"valid": 0, "first": 1, "last": 1, "row": 9,
                                     "tag": tag(5, 6, 1)})
    for kind in (EG, TAU):
        await program_table(cb, kind, random_table(rng, kind))
    shapes = [random_physics, random_full, random_ties, random_high]
    for i in range(n_events):
        start = None
        if cb.next_start is not None and rng.random() < 0.2:
            start = max(cb.next_start, cb.bench.cycle + SEEN_AFTER_ACK + 1) + int(rng.integers(1, 40))
        event = cb.add_event(shapes[i % len(shapes)](rng), random_em(rng, float(rng.choice([0.3, 0.9, 1.0]))),
                             bank=int(rng.integers(0, 2)), start=start, name=shapes[i % len(shapes)].__name__)
        if rng.random() < 0.3:
            # a few writes in the gap after the rows, which the next event must see
            await cb.wait_until(event.start + N_ROWS + LAT_CLUSTER + 1)
            for _ in range(int(rng.integers(1, 4))):
                kind = int(rng.integers(0, 2))
                await cb.write(kind, int(rng.integers(0, N_ETA_BINS)), int(rng.integers(0, N_ISO_BINS)),
                               int(rng.integers(0, 30000)))
    await cb.finish()


@cocotb.test()
async def test_reset_mid_event(dut):
    """Reset in the middle of an event: tables back to all ones, rows in flight lost, clean events after."""
    cb = await start_bench(dut)
    rng = seed_rng(7)
    cb.banks = [random_bank(rng), random_bank(rng)]
    cb.apply_settings()
    for cut in (1, 30, 60):
        for kind in (EG, TAU):
            await program_table(cb, kind, random_table(rng, kind))
        event = cb.add_event(random_physics(rng), em_all(), bank=1, name="cut by a reset")
        await cb.wait_until(event.start + cut)
        event.judged = True
        await cb.reset(cycles=2 + cut % 3)
        for kind in (EG, TAU):
            for e in (0, 7, 15):
                await cb.read(kind, e, int(rng.integers(0, N_ISO_BINS)))
        for k in range(2):
            cb.add_event(random_physics(rng), random_em(rng, 0.8), bank=k, name=f"after a reset at row {cut}")
        await cb.drain()
    await cb.finish()


# FORWARD ROWS
def forward_seeds_event():
    """Seeds in every forward row, equal towers across both boundaries, and central seeds at the
    boundaries with forward towers in their 3x3, 5x5 and 9x9 sums."""
    et = empty()
    for k, row in enumerate(FORWARD_ROWS):
        p = 4 + 9 * k
        et[row, p] = 600 + 20 * k
        et[row, p + 1] = 200
    central = []
    for c, p in ((ROW_CENTRAL_FIRST, 26), (ROW_CENTRAL_LAST, 8), (ROW_CENTRAL_FIRST + 1, 46),
                 (ROW_CENTRAL_LAST - 1, 64)):
        outward = -1 if c < N_ROWS // 2 else 1
        et[c, p] = 700
        et[c + outward, p] = 150
        et[c + 2 * outward, p + 1] = 90
        et[c + 3 * outward, p - 2] = 70
        if 0 <= c + 4 * outward < N_ROWS:
            et[c + 4 * outward, p - 3] = 60
        central.append((c, p))
    # ties across the boundaries: the earlier row wins
    et[ROW_CENTRAL_FIRST - 1, 70] = et[ROW_CENTRAL_FIRST, 70] = 500
    et[ROW_CENTRAL_LAST, 20] = et[ROW_CENTRAL_LAST + 1, 20] = 500
    return et, central


@cocotb.test()
async def test_forward_rows(dut):
    """Seeds in forward rows are offered and never kept, and are no candidates of the event, beside
    central seeds whose e/gamma and tau sums and isolation sums take forward towers. The central seeds
    at the boundary rows pass and then fail isolation with the threshold one step from the sum."""
    cb = await start_bench(dut)
    rng = seed_rng(5)
    et, central = forward_seeds_event()
    bins = Settings.default().calib_bin
    plans = []
    for kind in (EG, TAU):
        for c, p in central[:2]:
            raw, iso = (eg_sums if kind == EG else tau_sums)(et, c, p)
            plans.append((kind, c, p, iso, (bins[c], int(clusters.iso_et_bin(field_of(raw, False))))))
    for kind in (EG, TAU):
        keys = [entry for k, *_, entry in plans if k == kind]
        assert len(keys) == len(set(keys)), f"two {KIND_NAMES[kind]} plans share a table entry"
    first = [k % 2 == 0 for k in range(len(plans))]
    for passes in (first, [not x for x in first]):
        for (kind, c, p, iso, entry), want in zip(plans, passes):
            await cb.program(kind, {entry: planned_threshold(iso, want)})
        event = cb.add_event(et, em_all(), name="forward seeds and boundary isolation")
        check_plans(cb, event, plans, passes)
        result = model_event(event, cb.tables)
        seeds = [(c, p) for c, p in central if result.eg_slots[c][p // 2] is not None]
        assert seeds == central, f"test: central seeds {seeds} in the model, planned {central}"
        assert result.tau_slots[ROW_CENTRAL_FIRST][70 // 2] is None and \
            result.tau_slots[ROW_CENTRAL_LAST][20 // 2] is not None, "test: boundary ties not as planned"
        forward = clusters.seeds(et)[FORWARD_ROWS].sum()
        assert forward >= len(FORWARD_ROWS), f"test: only {forward} local maxima in forward rows"
        await cb.drain()
    shapes = [random_physics(rng), random_full(rng), random_ties(rng)]
    for k, shape in enumerate(shapes * (3 if LONG else 1)):
        cb.add_event(shape, random_em(rng, 0.6), bank=k % 2, name="random with forward rows")
    await cb.finish()
    assert cb.stats["forward_rows"] >= len(FORWARD_ROWS) * 5


# ISOLATION TERMS OF RHO
def area_for(term, rho):
    """Smallest area whose term at RHO is the given term."""
    area = -(-(term << 18) // rho)
    assert rho_term(rho, area) == term and area <= AREA_MAX
    return area


def set_areas(bank, kind, areas):
    """Area of every row given in areas ({row: area}) for one kind, the other rows 0."""
    values = [0] * N_ROWS
    for row, area in areas.items():
        values[row] = area
    if kind == EG:
        bank.rho_eg_area = values
    else:
        bank.rho_tau_area = values


def plan_areas(cb, plans, area_of):
    """Areas of the plan rows by kind from area_of(index, plan), in bank 0."""
    for kind in (EG, TAU):
        set_areas(cb.banks[0], kind, {plan[1]: area_of(k, plan) for k, plan in enumerate(plans) if plan[0] == kind})
    cb.apply_settings()


@cocotb.test()
async def test_rho_full_thresholds(dut):
    """Thresholds 65,534 and 65,535 on every planned entry with terms 0, 1 and 15,359 (RHO 15.0, area 0xFFFF):
    65,535 passes every sum and term, and 65,534 fails the tau sums above 65,535 only without a large
    enough term."""
    cb = await start_bench(dut)
    et, plans = isolation_plans()
    areas = [0, area_for(1, RHO_MAX), AREA_MAX]
    assert rho_term(RHO_MAX, AREA_MAX) == TERM_MAX
    seen = set()
    for threshold in (65534, THR_ALL):
        for kind in (EG, TAU):
            await cb.program(kind, {entry: threshold for k, *_, entry in plans if k == kind})
        for turn in range(len(areas)):
            plan_areas(cb, plans, lambda k, plan: areas[(k + turn) % len(areas)])
            event = cb.add_event(et, em_all(), rho=RHO_MAX, name=f"thresholds {threshold}, terms turn {turn}")
            terms = [rho_term(RHO_MAX, areas[(k + turn) % len(areas)]) for k in range(len(plans))]
            want = [threshold == THR_ALL or plan[3] <= threshold + term for plan, term in zip(plans, terms)]
            check_plans(cb, event, plans, want)
            seen |= {(threshold, term, ok) for term, ok in zip(terms, want)}
            await cb.drain()
    await cb.finish()
    assert (65534, 0, False) in seen and (65534, 1, True) in seen and (THR_ALL, TERM_MAX, True) in seen, \
        f"test: outcomes {sorted(seen)}"


def edge_term(iso):
    """Term planned for an isolation sum: the tau sums above 65,535 each get their own."""
    return {65534: 1, 65535: TERM_MAX, 65536: 7000, 73000: 12345}.get(iso, iso // 2)


@cocotb.test()
async def test_rho_thresholds_around_sum_minus_term(dut):
    """Thresholds one step either side of the isolation sum minus the term of the row, tau sums of 65,534 to
    73,000 among them, each candidate passing and then failing."""
    cb = await start_bench(dut)
    et, plans = isolation_plans()
    plan_areas(cb, plans, lambda k, plan: area_for(edge_term(plan[3]), RHO_MAX))
    first = [k % 2 == 0 for k in range(len(plans))]
    for passes in (first, [not x for x in first]):
        for (kind, c, p, iso, entry), want in zip(plans, passes):
            limit = iso - edge_term(iso) - (0 if want else 1)
            assert 0 <= limit < THR_ALL, f"test: threshold {limit}"
            await cb.program(kind, {entry: limit})
        event = cb.add_event(et, em_all(), rho=RHO_MAX, name="thresholds around the sum minus the term")
        check_plans(cb, event, plans, passes)
        await cb.drain()
    # the same thresholds with RHO 0 fail every candidate
    event = cb.add_event(et, em_all(), rho=0, name="thresholds around the sum minus the term, RHO 0")
    check_plans(cb, event, plans, [False] * len(plans))
    await cb.finish()


@cocotb.test()
async def test_rho_alternating_edge_rows(dut):
    """Candidates in rows 4 and 59 whose isolation flips with RHO from one event to the next, events 81 clocks
    apart in both banks, with junk on rho_i between the pulses."""
    cb = await start_bench(dut)
    cb.rho_idle = RHO_T.pack({"valid": 0, "tag": tag(77, 0x5A5A, 1), "rho": RHO_MAX, "good": 63})
    et, central = forward_seeds_event()
    bins = Settings.default().calib_bin
    plans = []
    for kind in (EG, TAU):
        for c, p in central[:2]:
            raw, iso = (eg_sums if kind == EG else tau_sums)(et, c, p)
            plans.append((kind, c, p, iso, (bins[c], int(clusters.iso_et_bin(field_of(raw, False))))))
    assert sorted({plan[1] for plan in plans}) == [ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST]
    # a term of 3 is needed: RHO 2.0 gives 2 on an area of 1.0, RHO 3.0 gives 3
    for kind, c, p, iso, entry in plans:
        await cb.program(kind, {entry: iso - 3})
    for bank in (0, 1):
        for kind in (EG, TAU):
            set_areas(cb.banks[bank], kind, {ROW_CENTRAL_FIRST: 1 << 6, ROW_CENTRAL_LAST: 1 << 6})
    cb.apply_settings()
    values = [2 << 12, 3 << 12]
    for k in range(12 if LONG else 6):
        event = cb.add_event(et, em_all(), bank=(k // 2) % 2, rho=values[k % 2], name=f"edge rows, event {k}")
        check_plans(cb, event, plans, [k % 2 == 1] * len(plans))
    await cb.finish()


def random_rho_bank(rng):
    s = random_bank(rng)
    for kind in (EG, TAU):
        pick = rng.integers(0, 4, size=N_ROWS)
        areas = np.where(pick == 0, 0, np.where(pick == 1, rng.integers(0, 0x800, size=N_ROWS),
                                                 np.where(pick == 2, rng.integers(0, AREA_MAX + 1, size=N_ROWS),
                                                          AREA_MAX)))
        set_areas(s, kind, {row: int(areas[row]) for row in range(N_ROWS)})
    return s


@cocotb.test()
async def test_rho_random(dut):
    """Random events back to back with random RHO, G, areas, banks and tables."""
    rng = seed_rng(8)
    n_events = 80 if LONG else 10
    cb = await start_bench(dut, budget=200 * n_events + 200000)
    cb.banks = [random_rho_bank(rng), random_rho_bank(rng)]
    cb.apply_settings()
    cb.rho_idle = int(rng.integers(0, 1 << RHO_T.width)) & ~(1 << (RHO_T.width - 1))
    for kind in (EG, TAU):
        await program_table(cb, kind, random_table(rng, kind))
    shapes = [random_physics, random_full, random_ties, random_high]
    for i in range(n_events):
        rho = int(rng.choice([0, 1 << 12, RHO_MAX, int(rng.integers(0, RHO_MAX + 1))]))
        bank = i % 2
        event = cb.add_event(shapes[i % len(shapes)](rng), random_em(rng, 0.8), bank=bank, rho=rho,
                             good=int(rng.integers(0, N_GOOD + 1)), name=shapes[i % len(shapes)].__name__)
        await cb.wait_until(event.start + 20)
        cb.banks[1 - bank] = random_rho_bank(rng)
        cb.apply_settings()
    await cb.finish()
