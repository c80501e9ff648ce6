import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, ReadOnly

from backtb import (CLOCK_NS, start, rng, cycle_now, skip, resolved, pack_fields, unpack_fields, pack_array,
                    unpack_array, pack_row_ctl, pack_tag, CAND_SPEC, CAND_W, CJET_SPEC, CJET_W,
                    Settings, pack_unit_banks, Failures, long_run, N_ROWS, ROW_LAST, FORWARD_ROWS)
from vymodel.calib import CalibLut, et_bin, bin_edges
from vymodel.regs import lut_table_addr

N_SLOTS = 18
EVENT_CLKS = 81
LAT_CALIB = 4
INIT_LIMIT = 200  # clocks allowed for the identity sweep in this test
RAW_MAX = (1 << 17) - 1
TBL_REQ_SPEC = [("req", 1), ("write", 1), ("addr", 14), ("wdata", 32)]
TBL_RSP_SPEC = [("ack", 1), ("rdata", 32)]


# STIMULUS
def raw_et(r):
    kind = r.random()
    if kind < 0.4:
        edge = r.choice(bin_edges())
        return min(max(edge + r.choice([-1, 0, 1]), 0), RAW_MAX)
    if kind < 0.6:
        return r.randint(0, 255)
    if kind < 0.95:
        return r.randint(0, 82863)
    return r.choice([82863, 98304, 98303, RAW_MAX, 65535, 65536])


def random_cands(r, fill):
    """18 slots as (phi, raw ET, sat) or None."""
    slots = []
    for s in range(N_SLOTS):
        if r.random() < fill:
            slots.append((4 * s + r.randint(0, 3), raw_et(r), r.random() < 0.04))
        else:
            slots.append(None)
    return slots


def pack_cands(r, slots):
    words = []
    for slot in slots:
        if slot is None:
            junk = r.random() < 0.3
            words.append(pack_fields(CAND_SPEC, dict(valid=0, sat=r.randint(0, 1) if junk else 0,
                                                     phi=r.randint(0, 127) if junk else 0,
                                                     et=r.randint(0, RAW_MAX) if junk else 0)))
        else:
            phi, et, sat = slot
            words.append(pack_fields(CAND_SPEC, dict(valid=1, sat=int(sat), phi=phi, et=et)))
    return pack_array(words, CAND_W)


def random_bins(r):
    s = Settings()
    s.calib_bin = [r.randint(0, 15) for _ in range(N_ROWS)]
    return s


def random_entry(r):
    mult = r.choice([1024, r.randint(0, 4096), r.randint(0, (1 << 18) - 1), (1 << 18) - 1, 0])
    offset = r.choice([0, r.randint(-2000, 2000), r.randint(-32768, 32767), -32768, 32767])
    return mult, offset


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.r = rng("driver")
        self.lut = CalibLut()
        self.fail = Failures(dut._log)
        self.banks = [Settings(), Settings()]
        self.expected = {}
        self.rows = 0
        self.jets = 0
        self.watcher = cocotb.start_soon(self.monitor())
        self.pending = {}  # (eta bin, ET bin) -> set of allowed entries while a write overlaps rows
        self.seen = {}  # input clock of a row -> (row, output slots)
        self.collect = True  # cleared while rows are lost to a reset

    def program(self, bank, settings):
        self.banks[bank] = settings
        self.dut.settings_i.value = pack_unit_banks("calib_settings_t", *self.banks)

    def allowed(self, eta_bin, bin_index):
        entries = {(self.lut.entry(eta_bin, bin_index).mult, self.lut.entry(eta_bin, bin_index).offset)}
        entries |= self.pending.get((eta_bin, bin_index), set())
        return entries

    def expected_row(self, row, bank, slots):
        """Per slot the set of allowed (valid, sat, phi, et) results."""
        eta_bin = self.banks[bank].calib_bin[row]
        out = []
        for slot in slots:
            if slot is None:
                out.append({(0, 0, 0, 0)})
                continue
            phi, raw, sat = slot
            results = set()
            for mult, offset in self.allowed(eta_bin, et_bin(raw)):
                probe = CalibLut()
                probe.set(eta_bin, et_bin(raw), mult, offset)
                et, flag = probe.calibrate(raw, sat, eta_bin)
                results.add((1, int(flag), phi, et))
            out.append(results)
        return out

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycle = cycle_now()
            ctl = resolved(dut.row_ctl_o)
            want = self.expected.pop(cycle, None)
            if want is None:
                self.fail.check(not (ctl >> 37) & 1, f"cycle {cycle}: row_ctl_o valid without a row {LAT_CALIB} clocks before")
                continue
            ctl_in, row, slots = want
            self.fail.check(ctl == ctl_in, f"cycle {cycle}: row_ctl_o {ctl:x}, sent {ctl_in:x}")
            jets = [unpack_fields(CJET_SPEC, w) for w in unpack_array(resolved(dut.jets_o), N_SLOTS, CJET_W)]
            self.seen[cycle - LAT_CALIB] = (row, jets)
            for s, (got, allowed) in enumerate(zip(jets, slots)):
                key = (got["valid"], got["sat"], got["phi"], got["et"])
                self.fail.check(key in allowed, f"cycle {cycle} row {row} slot {s}: {key}, model {sorted(allowed)}")
                self.jets += int(got["valid"])
            self.rows += 1

    async def event(self, fill=0.5, bank=None, rows=None, during=None):
        """The rows of an event back to back; `during` is started as a coroutine with row 0."""
        dut = self.dut
        r = self.r
        bank = r.randint(0, 1) if bank is None else bank
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), bank)
        side = None
        for row in range(N_ROWS):
            await RisingEdge(dut.clk_i)
            if row == 0 and during is not None:
                side = cocotb.start_soon(during)
            slots = rows[row] if rows is not None else random_cands(r, fill)
            ctl = pack_row_ctl(1, int(row == 0), int(row == N_ROWS - 1), row, tag)
            dut.row_ctl_i.value = ctl
            dut.cands_i.value = pack_cands(r, slots)
            if self.collect:
                self.expected[cycle_now() + LAT_CALIB] = (ctl, row, self.expected_row(row, bank, slots))
        await RisingEdge(dut.clk_i)
        dut.row_ctl_i.value = pack_row_ctl(0, 0, 0, r.randint(0, 63), r.getrandbits(29))
        dut.cands_i.value = pack_cands(r, random_cands(r, 0.5))
        if side is not None:
            await side
        await skip(dut, EVENT_CLKS - N_ROWS - 1)

    async def access(self, write, addr, wdata=0, limit=70):
        """One table access, held until the ack; returns (rdata, clocks to the ack)."""
        dut = self.dut
        dut.lut_req_i.value = pack_fields(TBL_REQ_SPEC, dict(req=1, write=int(write), addr=addr, wdata=wdata))
        raised = cycle_now()
        while True:
            await ReadOnly()
            rsp = unpack_fields(TBL_RSP_SPEC, resolved(dut.lut_rsp_o))
            if rsp["ack"]:
                break
            if cycle_now() - raised > limit:
                self.fail.check(False, f"no ack {limit} clocks after a request to {addr:#x}")
                break
            await RisingEdge(dut.clk_i)
        self.fail.check(resolved(dut.init_done_o) == 1, "table ack before init_done_o")
        waited = cycle_now() - raised
        await RisingEdge(dut.clk_i)
        dut.lut_req_i.value = 0
        return rsp["rdata"], waited

    async def write_entry(self, eta_bin, bin_index, mult, offset, check=True):
        _, w1 = await self.access(True, lut_table_addr(eta_bin, bin_index, 0), mult | (self.r.getrandbits(14) << 18))
        _, w2 = await self.access(True, lut_table_addr(eta_bin, bin_index, 1), (offset & 0xFFFF) | (self.r.getrandbits(16) << 16))
        self.lut.set(eta_bin, bin_index, mult, offset)
        return max(w1, w2)

    async def read_entry(self, eta_bin, bin_index):
        mult, w1 = await self.access(False, lut_table_addr(eta_bin, bin_index, 0))
        offset, w2 = await self.access(False, lut_table_addr(eta_bin, bin_index, 1))
        want = self.lut.entry(eta_bin, bin_index)
        self.fail.check((mult, offset) == (want.mult, want.offset & 0xFFFF),
                        f"read of entry {eta_bin},{bin_index}: {mult:#x} {offset:#x}, "
                        f"model {want.mult:#x} {want.offset & 0xFFFF:#x}")
        return max(w1, w2)

    async def finish(self):
        await skip(self.dut, LAT_CALIB + 2)
        self.watcher.cancel()
        for cycle in sorted(self.expected):
            self.fail.check(False, f"cycle {cycle}: row missing on row_ctl_o")
        self.dut._log.info(f"{self.rows} rows and {self.jets} jets checked")
        self.fail.done()


async def setup(dut, wait_init=True):
    dut.settings_i.value = pack_unit_banks("calib_settings_t", Settings(), Settings())
    dut.row_ctl_i.value = 0
    dut.cands_i.value = 0
    dut.lut_req_i.value = 0
    await start(dut)
    bench = Bench(dut)
    if wait_init:
        await wait_init_done(bench)
    return bench


async def wait_init_done(bench):
    for k in range(INIT_LIMIT):
        await ReadOnly()
        if resolved(bench.dut.init_done_o):
            await RisingEdge(bench.dut.clk_i)
            bench.dut._log.info(f"init_done_o {k} clocks after reset")
            return k
        await RisingEdge(bench.dut.clk_i)
    raise AssertionError(f"init_done_o not set {INIT_LIMIT} clocks after reset")


@cocotb.test()
async def identity_after_reset(dut):
    """Identity LUT: raw ET passes, above 65,535 it clamps with the flag, saturated bypasses."""
    bench = await setup(dut)
    r = rng()
    bench.program(0, Settings())
    bench.program(1, random_bins(r))
    for _ in range(6):
        await bench.event(fill=0.6)
    await bench.finish()


@cocotb.test()
async def write_right_after_reset(dut):
    """A LUT write raised with the reset release waits for the sweep and sticks (DR5)."""
    dut.settings_i.value = pack_unit_banks("calib_settings_t", Settings(), Settings())
    dut.row_ctl_i.value = 0
    dut.cands_i.value = 0
    dut.lut_req_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    dut.rst_ni.value = 0
    await skip(dut, 4)
    bench = Bench(dut)
    eta_bin = Settings().calib_bin[20]
    bin_index = et_bin(3000)
    mult_addr = lut_table_addr(eta_bin, bin_index, 0)
    dut.rst_ni.value = 1
    _, waited = await bench.access(True, mult_addr, 2048)
    dut._log.info(f"write raised at the reset release acknowledged after {waited} clocks")
    await bench.write_entry(eta_bin, bin_index, 2048, -7)
    await bench.read_entry(eta_bin, bin_index)
    rows = [[None] * N_SLOTS for _ in range(N_ROWS)]
    rows[20][3] = (13, 3000, False)
    rows[20][4] = (17, 2048, False)
    await bench.event(bank=0, rows=rows)
    await bench.read_entry(eta_bin, bin_index)
    await bench.finish()


@cocotb.test()
async def programmed_lut(dut):
    """Every field written and read back, then random events across every ET bin edge."""
    bench = await setup(dut)
    r = rng()
    for eta_bin in range(16):
        for bin_index in range(32):
            await bench.write_entry(eta_bin, bin_index, *random_entry(r))
    for eta_bin in range(16):
        for bin_index in range(32):
            await bench.read_entry(eta_bin, bin_index)
    bench.program(0, random_bins(r))
    bench.program(1, random_bins(r))
    for _ in range(40 if long_run() else 10):
        await bench.event(fill=0.7)
    # every edge of every bin in one event per eta bin
    edges = bin_edges()
    for eta_bin in range(16):
        s = Settings()
        s.calib_bin = [eta_bin] * N_ROWS
        bench.program(0, s)
        values = sorted({min(max(e + d, 0), RAW_MAX) for e in edges for d in (-1, 0, 1)} | {RAW_MAX})
        rows = []
        for row in range(N_ROWS):
            slots = [None] * N_SLOTS
            for s_index in range(N_SLOTS):
                k = row * N_SLOTS + s_index
                if k < len(values):
                    slots[s_index] = (4 * s_index, values[k], False)
            rows.append(slots)
        await bench.event(bank=0, rows=rows)
    await bench.finish()


@cocotb.test()
async def clamp_and_bypass(dut):
    """Largest multiplier and offset overflow, negative results, saturated candidates."""
    bench = await setup(dut)
    s = Settings()
    s.calib_bin = [row % 16 for row in range(N_ROWS)]
    bench.program(0, s)
    await bench.write_entry(1, 31, (1 << 18) - 1, 32767)
    await bench.write_entry(2, 20, 1, -32768)
    await bench.write_entry(3, 16, 1024, 1)
    await bench.write_entry(3, 17, 1023, -1)
    rows = [[None] * N_SLOTS for _ in range(N_ROWS)]
    rows[1] = [(4 * k, 98304 + 1000 * k, k % 5 == 0) for k in range(N_SLOTS)]
    rows[2] = [(4 * k, 4096 + 100 * k, k % 7 == 0) for k in range(N_SLOTS)]
    rows[3] = [(4 * k, 65535 - 9 + k, False) if k < 9 else (4 * k, 65536 + 16384 + k, False)
               for k in range(N_SLOTS)]
    rows[ROW_LAST] = [(4 * k, 0, k % 2 == 0) for k in range(N_SLOTS)]
    await bench.event(bank=0, rows=rows)
    await bench.finish()


@cocotb.test()
async def access_during_rows(dut):
    """Reads and writes raised at every row of an event: bounded wait, old or new entry seen."""
    bench = await setup(dut)
    r = rng()
    bench.program(0, Settings())
    bench.program(1, Settings())
    worst = 0
    for start_row in list(range(0, N_ROWS + 4, 3 if long_run() else 11)):
        eta_bin = r.randint(0, 15)
        bin_index = r.randint(8, 28)
        mult, offset = random_entry(r)
        old = bench.lut.entry(eta_bin, bin_index)

        async def writer():
            nonlocal worst
            await skip(dut, start_row)
            bench.pending[(eta_bin, bin_index)] = {(old.mult, old.offset), (mult, offset)}
            worst = max(worst, await bench.write_entry(eta_bin, bin_index, mult, offset))
            worst = max(worst, await bench.read_entry(eta_bin, bin_index))

        await bench.event(fill=0.8, during=writer())
        await skip(dut, LAT_CALIB + 1)
        bench.pending.clear()
    dut._log.info(f"longest wait for an ack with rows flowing: {worst} clocks")
    bench.fail.check(worst <= N_ROWS + 4, f"table ack took {worst} clocks, more than {N_ROWS + 4}")
    await bench.finish()


# one candidate in every fourth row, all in one ET bin of one eta bin
SPARSE_ETA_BIN = 5
SPARSE_RAW = 2100
SPARSE_STEP = 15
SPARSE_MULTS = [1536, 700, 1900, 1300, 850, 2200, 760, 1650]


@cocotb.test()
async def write_between_rows(dut):
    """Multiplier writes raised at rows spread over events whose rows hold a candidate in every
    fourth row: each write lands between two candidate rows of its event, the rows that enter
    before its ack take the old entry and the rows from the ack on the new one."""
    bench = await setup(dut)
    s = Settings()
    s.calib_bin = [SPARSE_ETA_BIN] * N_ROWS
    bench.program(0, s)
    bench.program(1, s)
    bin_index = et_bin(SPARSE_RAW)
    rows = [[None] * N_SLOTS for _ in range(N_ROWS)]
    jet_rows = list(range(0, N_ROWS, 4))
    for row in jet_rows:
        raw = SPARSE_RAW + SPARSE_STEP * row
        assert et_bin(raw) == bin_index
        rows[row][row % N_SLOTS] = (4 * (row % N_SLOTS), raw, False)
    mults = iter(SPARSE_MULTS * 8)
    for start_row in range(2, N_ROWS - 8, 1 if long_run() else 5):
        old = bench.lut.entry(SPARSE_ETA_BIN, bin_index)
        mult = next(mults)
        ack = []

        async def writer():
            await skip(dut, start_row)
            bench.pending[(SPARSE_ETA_BIN, bin_index)] = {(old.mult, old.offset), (mult, old.offset)}
            raised = cycle_now()
            _, waited = await bench.access(True, lut_table_addr(SPARSE_ETA_BIN, bin_index, 0), mult)
            ack.append(raised + waited)
            bench.lut.set(SPARSE_ETA_BIN, bin_index, mult, old.offset)

        bench.seen.clear()
        await bench.event(bank=0, rows=rows, during=writer())
        await skip(dut, LAT_CALIB + 1)
        bench.pending.clear()

        before = after = 0
        for clock, (row, jets) in sorted(bench.seen.items()):
            if row not in jet_rows:
                continue
            new_entry = clock >= ack[0]
            probe = CalibLut()
            probe.set(SPARSE_ETA_BIN, bin_index, mult if new_entry else old.mult, old.offset)
            want, _ = probe.calibrate(SPARSE_RAW + SPARSE_STEP * row, False, SPARSE_ETA_BIN)
            got = jets[row % N_SLOTS]["et"]
            bench.fail.check(got == want, f"write raised at row {start_row}, acknowledged at clock {ack[0]}: "
                                          f"row {row} entered at clock {clock} gave ET {got}, the "
                                          f"{'new' if new_entry else 'old'} entry gives {want}")
            before += not new_entry
            after += new_entry
        dut._log.info(f"write raised at row {start_row}: {before} candidate rows before its ack, {after} after")
        bench.fail.check(before and after, f"write raised at row {start_row} did not land between the candidate "
                                           f"rows of its event ({before} before its ack, {after} after)")
    await bench.finish()


@cocotb.test()
async def reset_restores_identity(dut):
    """Rows in the pipeline at a reset are lost, and the LUT is identity again after the release."""
    bench = await setup(dut)
    r = rng()
    for eta_bin in range(16):
        await bench.write_entry(eta_bin, r.randint(0, 31), *random_entry(r))
    task = cocotb.start_soon(bench.event(fill=0.5))
    await skip(dut, 20)
    dut.rst_ni.value = 0
    bench.collect = False
    bench.expected.clear()
    await task
    dut.rst_ni.value = 1
    bench.collect = True
    bench.lut.reset()
    await wait_init_done(bench)
    for eta_bin in range(16):
        for bin_index in range(0, 32, 5):
            await bench.read_entry(eta_bin, bin_index)
    for _ in range(3):
        await bench.event(fill=0.6)
    await bench.finish()


@cocotb.test()
async def eta_bin_map_of_every_row(dut):
    """The reset map puts row r in eta bin floor(r / 4), forward rows included, and a programmed map
    of all 64 rows is followed row by row, with an entry per eta bin that tells the bins apart."""
    bench = await setup(dut)
    r = rng("eta bins")
    reset_map = Settings().calib_bin
    want = [row // 4 for row in range(N_ROWS)]
    assert list(reset_map) == want, f"model reset map {list(reset_map)}, expected floor(row / 4)"
    for eta_bin in range(16):
        for bin_index in range(32):
            await bench.write_entry(eta_bin, bin_index, 1024 + 64 * eta_bin + bin_index, 3 * eta_bin - 7)
    programmed = Settings()
    programmed.calib_bin = [r.randint(0, 15) for _ in range(N_ROWS)]
    for k, row in enumerate(FORWARD_ROWS):
        programmed.calib_bin[row] = 15 - 2 * k if k < 4 else 2 * (k - 4) + 1
    bench.program(0, Settings())
    bench.program(1, programmed)
    rows = [[(4 * s + row % 4, raw_et(r), False) if (s + row) % 3 else None for s in range(N_SLOTS)]
            for row in range(N_ROWS)]
    for bank in (0, 1, 0, 1):
        await bench.event(bank=bank, rows=rows)
    await bench.finish()
