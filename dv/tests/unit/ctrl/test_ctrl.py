import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, ReadOnly, ValueChange

from backtb import (CLOCK_NS, start, rng, cycle_now, skip, resolved, pack_fields, unpack_fields, pack_array,
                    pack_row_ctl, pack_tag, DECISION_SPEC, Settings, SETTINGS_W, Failures, long_run, N_ROWS,
                    N_TOWERS, ROW_LAST, N_PHI, unpack_array)
from vymodel import regs
from vymodel.settings import GLOBAL_BUCKET
from vytb import svpack

PKG = svpack.package()
REG_PKG = svpack.Package([svpack.ROOT / "rtl" / "pkg" / "vy_pkg.sv", svpack.ROOT / "rtl" / "pkg" / "vy_reg_pkg.sv"])
EVENT_CLKS = 81
DECISION_AFTER_RELEASE = PKG.params["PHASE_DECISION"] - PKG.params["PHASE_RELEASE"]
N_LANES = 36
TBL_REQ_SPEC = [("req", 1), ("write", 1), ("addr", 14), ("wdata", 32)]
TBL_RSP_SPEC = [("ack", 1), ("rdata", 32)]
COND_STATS_SPEC = [("valid", 1), ("parity_errors", 13), ("saturated", 13), ("masks_set", 13),
                   ("masks_released", 13)]
VERDICT_KIND = {2: 0, 3: 1, 4: 2, 5: 3, 6: 4}  # verdict code to counter kind
APB_LIMIT = 400
WRITE_WAITS = 2  # also for a transfer answered with PSLVERR
READ_WAITS = 3
TAG_SPEC_W = 29


# APB MASTER
class Apb:
    def __init__(self, dut):
        self.dut = dut
        self.r = rng("apb")
        self.log = []

    async def transfer(self, addr, write, data=0, strb=0xF, limit=APB_LIMIT):
        """One transfer from the next clock; returns (rdata, pslverr, wait states, completion cycle)."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = addr
        dut.pwdata_i.value = data if write else self.r.getrandbits(32)
        dut.pstrb_i.value = strb if write else 0
        dut.pprot_i.value = self.r.getrandbits(3)
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        waits = 0
        while True:
            await ReadOnly()
            if resolved(dut.pready_o):
                break
            waits += 1
            if waits > limit:
                raise AssertionError(f"no PREADY {limit} clocks into the access to {addr:#06x}")
            await RisingEdge(dut.clk_i)
        rdata = resolved(dut.prdata_o)
        err = resolved(dut.pslverr_o)
        done = cycle_now()
        await RisingEdge(dut.clk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        self.log.append((addr, write, data, strb, rdata, err, waits, done))
        return rdata, err, waits, done

    async def read(self, addr, **kw):
        rdata, err, _, _ = await self.transfer(addr, False, **kw)
        return rdata, err

    async def write(self, addr, data, strb=0xF, **kw):
        _, err, _, done = await self.transfer(addr, True, data, strb, **kw)
        return err, done


# TABLE UNITS
class TableUnit:
    """Answers one table port after a random delay and keeps its own memory."""

    def __init__(self, dut, name, fail, default=0, width=32):
        self.dut = dut
        self.req = getattr(dut, f"{name}_req_o")
        self.rsp = getattr(dut, f"{name}_rsp_i")
        self.name = name
        self.fail = fail
        self.memory = {}
        self.default = default  # content of an entry never written
        self.width = width  # data bits the unit keeps and returns
        self.accesses = []
        self.acks = []  # clock after whose edge each ack is driven
        self.r = rng(name)
        self.delay = (0, 6)
        self.rsp.value = 0
        self.task = cocotb.start_soon(self.serve())

    async def serve(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            req = unpack_fields(TBL_REQ_SPEC, resolved(self.req))
            if not req["req"]:
                continue
            for _ in range(self.r.randint(*self.delay)):
                await RisingEdge(dut.clk_i)
                await ReadOnly()
                again = unpack_fields(TBL_REQ_SPEC, resolved(self.req))
                self.fail.check(again == req, f"{self.name} request changed before its ack")
            await RisingEdge(dut.clk_i)
            rdata = self.memory.get(req["addr"], self.default) if not req["write"] else 0
            if req["write"]:
                self.memory[req["addr"]] = req["wdata"] & ((1 << self.width) - 1)
            self.accesses.append((req["write"], req["addr"], req["wdata"] if req["write"] else None))
            self.acks.append(cycle_now())
            self.rsp.value = pack_fields(TBL_RSP_SPEC, dict(ack=1, rdata=rdata))
            await RisingEdge(dut.clk_i)
            self.rsp.value = pack_fields(TBL_RSP_SPEC, dict(ack=0, rdata=self.r.getrandbits(32)))
            await ReadOnly()
            again = unpack_fields(TBL_REQ_SPEC, resolved(self.req))
            self.fail.check(not again["req"], f"{self.name} request still high in the clock after its ack")


# MODEL OF THE REGISTER BLOCK
class Model:
    def __init__(self):
        self.staging = regs.staging_words(Settings())
        self.banks = [Settings(), Settings()]
        self.active = 0
        self.pending = False
        self.live = {regs.CONTROL: 0, regs.LANE_ENABLE_LO: 0xFFFFFFFF, regs.LANE_ENABLE_HI: 0xF,
                     regs.SLOT: 0, regs.ORBIT: 3564, regs.SPY_CONTROL: 0, regs.SPY_BCID: 0, regs.SPY_ADDR: 0}
        self.spy_inputs = (0, 0, 0, 0)  # armed, captured, bcid, event number
        self.counters = {addr: 0 for addr in regs.counter_addresses()}

    def write(self, addr, data, strb):
        """Effect of an ordinary register write; returns the expected PSLVERR."""
        region = regs.region(addr)
        if region is None or region in ("counter", "hot"):
            return 1
        if region in ("lut", "mask", "iso"):
            return int(strb != 0xF)
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)
        if region == "staging":
            mask = regs.staging_masks()[addr]
            self.staging[addr] = (self.staging[addr] & ~byte_mask | data & byte_mask) & mask
            return 0
        access, _, mask = regs.CONTROL_REGS[addr]
        if access == "RO":
            return 1
        if addr in self.live:
            self.live[addr] = (self.live[addr] & ~byte_mask | data & byte_mask) & mask
        return 0

    def read(self, addr, status_bits=0):
        region = regs.region(addr)
        if region == "staging":
            return self.staging[addr]
        if region == "counter":
            return self.counters[addr]
        if addr in self.live:
            return self.live[addr]
        if addr == regs.ID:
            return regs.ID_VALUE
        if addr in (regs.RESYNC, regs.COUNTER_CLEAR, regs.HOT_CLEAR):
            return 0
        if addr == regs.COMMIT:
            return int(self.pending)
        if addr == regs.STATUS:
            return status_bits | (regs.STATUS_COMMIT_PENDING if self.pending else 0) | (
                regs.STATUS_ACTIVE_BANK if self.active else 0)
        if addr == regs.CFG_ERROR_LO:
            return self.banks[self.active].cfg_error() & 0xFFFFFFFF
        if addr == regs.CFG_ERROR_HI:
            return self.banks[self.active].cfg_error() >> 32
        if addr == regs.SPY_STATUS:
            armed, captured, bcid, _ = self.spy_inputs
            return armed | (captured << 1) | (bcid << 16)
        if addr == regs.SPY_EVENT:
            return self.spy_inputs[3]
        raise KeyError(hex(addr))

    def count(self, addr, amount=1):
        limit = 0xFFFF if addr < 0x0900 else 0xFFFFFFFF
        self.counters[addr] = min(self.counters[addr] + amount, limit)

    def decision(self, d):
        self.count(regs.EVENTS_DECIDED)
        if d["accept"]:
            self.count(regs.EVENTS_ACCEPTED)
        for i in range(32):
            if (d["fired"] >> i) & 1:
                self.count(regs.item_fired(i))
            if d["accept"] and (d["eligible"] >> i) & 1:
                self.count(regs.item_accepted(i))
        if d["fired"] and not d["accept"]:
            for cause in range(4):
                if (d["veto"] >> cause) & 1:
                    self.count(regs.veto(cause))

    def clear_counters(self):
        for addr in self.counters:
            self.counters[addr] = 0


# BENCH
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.fail = Failures(dut._log)
        self.apb = Apb(dut)
        self.model = Model()
        self.r = rng("bench")
        self.units = {name: TableUnit(dut, name, self.fail) for name in ("lut", "mask", "hot", "spy")}
        self.units["iso"] = TableUnit(dut, "iso", self.fail, default=regs.ISO_RESET, width=16)
        self.inflight = []  # (bank, decision cycle)
        self.traffic = False
        self.bank_watch = cocotb.start_soon(self.watch_banks())
        self.copies = []
        self.copy_sets = []  # (copy cycle, target bank, settings copied)
        self.copy_delays = []
        self.decided = []
        self.commit_requests = []
        self.events = 0

    async def watch_banks(self):
        """Sees every change of active_bank_o and checks the copy that comes with it."""
        dut = self.dut
        await ReadOnly()
        last = resolved(dut.active_bank_o)
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            now = resolved(dut.active_bank_o)
            if now == last:
                continue
            cycle = cycle_now()
            target = now
            m = self.model
            self.fail.check(m.pending, f"cycle {cycle}: active bank changed with no commit pending")
            busy = [c for bank, c in self.inflight if bank == target and c >= cycle - 1]
            self.fail.check(not busy, f"cycle {cycle}: copy into bank {target} with an event in flight on it "
                                      f"(decision at {busy})")
            banks = unpack_settings(dut)
            copy = regs.settings_from_staging(m.staging)
            self.fail.check(banks[target] == copy, f"cycle {cycle}: bank {target} after the copy differs from staging")
            self.fail.check(banks[1 - target] == m.banks[1 - target], f"cycle {cycle}: other bank changed at the copy")
            # The copy clock follows the first clock with the commit pending and the bank free. A free
            # bank gives the clock after PREADY of the COMMIT write. An event stays in flight in the
            # clock of its decision pulse, so a decision gives the second clock after it.
            frees = [c + 1 for bank, c in self.decided if bank == target and c < cycle]
            free_from = max(frees + [self.commit_requests[-1] if self.commit_requests else 0])
            self.fail.check(cycle == free_from + 2, f"cycle {cycle}: active bank switched, expected at "
                                                    f"{free_from + 2} (commit done or bank free at {free_from})")
            self.copy_delays.append(cycle - free_from)
            m.banks[target] = copy
            self.copy_sets.append((cycle, target, copy))
            m.active = target
            m.pending = False
            self.copies.append(cycle)
            last = now

    def set_spy_inputs(self, armed, captured, bcid, event_num):
        dut = self.dut
        dut.spy_armed_i.value = armed
        dut.spy_captured_i.value = captured
        dut.spy_tag_i.value = pack_tag(bcid, event_num, self.r.randint(0, 1))
        self.model.spy_inputs = (armed, captured, bcid, event_num)

    def check_wait_states(self):
        """Ordinary transfers: 2 wait clocks for a write or an error, 3 for a register read."""
        for addr, write, data, strb, rdata, err, waits, done in self.apb.log:
            region = regs.region(addr)
            if region in ("lut", "mask", "hot", "iso") and not err or addr == regs.SPY_DATA and not write:
                continue
            want = WRITE_WAITS if write or err else READ_WAITS
            self.fail.check(waits == want, f"{'write' if write else 'read'} {addr:#06x}: {waits} wait clocks, "
                                           f"expected {want}")

    async def write(self, addr, data, strb=0xF, expect_wait=False):
        err, done = await self.apb.write(addr, data, strb)
        want = self.model.write(addr, data, strb)
        self.fail.check(err == want, f"write {addr:#06x}: PSLVERR {err}, expected {want}")
        return err, done

    async def read_check(self, addr, status_bits=None):
        rdata, err = await self.apb.read(addr)
        region = regs.region(addr)
        if addr == regs.SPY_DATA:
            unit = self.units["spy"]
            want = unit.memory.get(self.model.live[regs.SPY_ADDR], 0)
            self.fail.check(err == 0 and rdata == want, f"SPY_DATA at {self.model.live[regs.SPY_ADDR]}: {rdata:#x}, "
                                                        f"spy buffer holds {want:#x}")
            self.model.live[regs.SPY_ADDR] = (self.model.live[regs.SPY_ADDR] + 1) % regs.SPY_WORDS
            return rdata
        if region is None:
            self.fail.check(err == 1, f"read of unmapped {addr:#06x}: no PSLVERR")
            return rdata
        self.fail.check(err == 0, f"read {addr:#06x}: PSLVERR")
        if region in ("lut", "mask", "hot", "iso"):
            return rdata
        if status_bits is None:
            status_bits = self.status_inputs()
        want = self.model.read(addr, status_bits)
        self.fail.check(rdata == want, f"read {addr:#06x}: {rdata:#010x}, model {want:#010x}")
        return rdata

    def status_inputs(self):
        dut = self.dut
        init_done = int(dut.cond_init_done_i.value) & int(dut.calib_init_done_i.value)
        return (init_done * regs.STATUS_INIT_DONE | int(dut.locked_i.value) * regs.STATUS_LOCKED
                | int(dut.searching_i.value) * regs.STATUS_SEARCHING)

    async def commit(self):
        err, done = await self.write(regs.COMMIT, 1)
        self.model.pending = True
        self.commit_requests.append(done)
        return done

    def check_banks(self, where):
        banks = unpack_settings(self.dut)
        for b in range(2):
            self.fail.check(banks[b] == self.model.banks[b], f"{where}: settings bank {b} differs from the model")

    # EVENTS
    async def event(self, stats=True):
        """Release of one event (every row) and its decision DECISION_AFTER_RELEASE clocks after row 0."""
        dut = self.dut
        r = self.r
        await ReadOnly()
        bank = resolved(dut.active_bank_o)
        await RisingEdge(dut.clk_i)
        start_cycle = cycle_now()
        self.inflight.append((bank, start_cycle + DECISION_AFTER_RELEASE))
        tag = pack_tag(r.getrandbits(12), self.events & 0xFFFF, bank)
        self.events += 1
        banks_now = unpack_settings(dut)
        self.fail.check(banks_now[bank] == self.model.banks[bank], f"event {self.events}: bank {bank} at row 0 "
                                                                   "differs from the model")
        for row in range(N_ROWS):
            dut.release_ctl_i.value = pack_row_ctl(1, int(row == 0), int(row == N_ROWS - 1), row, tag)
            if row == 10 and stats:
                verdicts = [r.choice([0, 0, 0, 1, 2, 3, 4, 5, 6]) for _ in range(N_LANES)]
                dut.link_stats_i.value = (1 << (3 * N_LANES)) | pack_array(verdicts, 3)
                for lane, v in enumerate(verdicts):
                    if v in VERDICT_KIND:
                        self.model.count(regs.lane_err(lane, VERDICT_KIND[v]))
            elif row == 40 and stats:
                amounts = dict(valid=1, parity_errors=r.randint(0, 20), saturated=r.choice([0, 1, N_TOWERS]),
                               masks_set=r.randint(0, 3), masks_released=r.randint(0, 3))
                dut.cond_stats_i.value = pack_fields(COND_STATS_SPEC, amounts)
                self.model.count(regs.PARITY_ERRORS, amounts["parity_errors"])
                self.model.count(regs.SATURATED_TOWERS, amounts["saturated"])
                self.model.count(regs.MASKS_SET, amounts["masks_set"])
                self.model.count(regs.MASKS_RELEASED, amounts["masks_released"])
            else:
                dut.link_stats_i.value = 0
                dut.cond_stats_i.value = 0
            await RisingEdge(dut.clk_i)
        dut.release_ctl_i.value = 0
        dut.link_stats_i.value = 0
        dut.cond_stats_i.value = 0
        cocotb.start_soon(self.decide(tag, bank, start_cycle + DECISION_AFTER_RELEASE, stats))

    async def decide(self, tag, bank, at, stats):
        dut = self.dut
        r = self.r
        await skip(dut, at - cycle_now())
        banks_now = unpack_settings(dut)
        self.fail.check(banks_now[bank] == self.model.banks[bank], f"decision at {at}: bank {bank} changed "
                                                                   "while its event was in flight")
        accept = r.randint(0, 1)
        d = dict(valid=1, tag=tag, accept=accept, fired=r.getrandbits(32) if r.random() < 0.7 else 0,
                 eligible=r.getrandbits(32), veto=0 if accept else r.getrandbits(4))
        dut.decision_i.value = pack_fields(DECISION_SPEC, d)
        if stats:
            self.model.decision(d)
        dropped = stats and r.random() < 0.2
        dut.dropped_i.value = int(dropped)
        if dropped:
            self.model.count(regs.RECORDS_DROPPED)
        await RisingEdge(dut.clk_i)
        d["valid"] = 0
        dut.decision_i.value = pack_fields(DECISION_SPEC, d)
        dut.dropped_i.value = 0
        self.inflight = [e for e in self.inflight if e[1] != at]
        self.decided.append((bank, at))

    async def traffic_loop(self, count, stats=True):
        for _ in range(count):
            await self.event(stats)
            await skip(self.dut, EVENT_CLKS - N_ROWS)
        await skip(self.dut, DECISION_AFTER_RELEASE - EVENT_CLKS + N_ROWS + 4)

    async def quiet(self):
        while self.inflight:
            await skip(self.dut, 5)
        await skip(self.dut, 4)


UNIT_PORTS = {f"{unit}_settings_o": f"{unit}_settings_t"
              for unit in ("cond", "finder", "rho", "calib", "cluster", "sums", "mass", "trijet", "menu", "throttle")}


def unpack_settings(dut):
    """Both banks, put together from the settings ports of the units."""
    values = {typ: resolved(getattr(dut, port)) for port, typ in UNIT_PORTS.items()}
    bits, faults = svpack.banks_from_units(values)
    assert not faults, f"unit settings ports: {faults}"
    return [Settings.unpack(b) for b in bits]


def set_init_done(dut, value, calib=None):
    """Both table flags of the units, or each on its own when calib is given."""
    dut.cond_init_done_i.value = value
    dut.calib_init_done_i.value = value if calib is None else calib


def drive_idle(dut):
    for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i", "locked_i",
                 "searching_i", "release_ctl_i", "decision_i", "link_stats_i", "cond_stats_i", "dropped_i",
                 "mask_rsp_i", "hot_rsp_i", "lut_rsp_i", "iso_rsp_i", "spy_rsp_i", "spy_armed_i",
                 "spy_captured_i", "spy_tag_i"):
        getattr(dut, name).value = 0
    set_init_done(dut, 1)


async def setup(dut):
    drive_idle(dut)
    await start(dut)
    return Bench(dut)


def random_settings(r):
    return Settings.unpack(r.getrandbits(SETTINGS_W))


# TESTS
@cocotb.test()
async def reset_values(dut):
    """Access in the first clock after reset, then every control, staging and counter register."""
    drive_idle(dut)
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    dut.rst_ni.value = 0
    await skip(dut, 3)
    await ReadOnly()
    ok = not resolved(dut.pready_o)
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench = Bench(dut)
    bench.fail.check(ok, "PREADY high in reset")
    await bench.read_check(regs.ID)
    bench.check_banks("after reset")
    bench.fail.check(resolved(dut.active_bank_o) == 0, "active bank after reset")
    bench.fail.check(resolved(dut.run_o) == 0 and resolved(dut.lane_enable_o) == (1 << N_LANES) - 1
                     and resolved(dut.orbit_o) == 3564 and resolved(dut.slot_o) == 0, "live outputs after reset")
    for addr in regs.CONTROL_REGS:
        await bench.read_check(addr)
    for addr in sorted(regs.staging_masks()):
        await bench.read_check(addr)
    for addr in regs.counter_addresses():
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.fail.done()


@cocotb.test()
async def staging_read_write(dut):
    """Every staging register written with random data and byte strobes, then read back."""
    bench = await setup(dut)
    r = rng()
    addrs = sorted(regs.staging_masks())
    for addr in addrs:
        await bench.write(addr, r.getrandbits(32), r.choice([0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0x0]))
    for addr in addrs:
        await bench.read_check(addr)
    for addr in r.sample(addrs, 40):
        await bench.write(addr, r.getrandbits(32), 0)
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.check_banks("staging writes without commit")
    bench.fail.done()


@cocotb.test()
async def slave_errors(dut):
    """PSLVERR for holes, unaligned addresses, read-only registers and table rules, with nothing changed."""
    bench = await setup(dut)
    r = rng()
    holes = [0x004C, 0x03FC, 0x0400 + 0x20 * 3 + 4 * 5, 0x0400 + 0x20 * 35 + 4 * 7, 0x0400 + 0x20 * 36,
             0x0930, 0x0B00, 0x0FFC, 0x1250, 0x1298, 0x12FC, 0x138C, 0x138C + 0x10 * 7, 0x1708, 0x171C,
             0x1760, 0x177C, 0x1790, 0x17FC, 0x18E0, 0x18FC, 0x1C00, 0x1FFC, 0x200C, 0x23FC, 0x2400,
             0x3FFC, 0x5800, 0x7FFC, 0x8120,
             0x8000 + 512 * ROW_LAST + 4 * N_PHI, 0xF1FC, 0xFFFC]
    holes += [r.randrange(0, 1 << 16) | 1 for _ in range(5)] + [0x1002, 0x0013, 0x4001, 0x140E, 0x5001, 0x57FE,
                                                                  0x1801, 0x18C6, 0x1292, 0x1903, 0x1A01,
                                                                  0x1BFE]
    for addr in holes:
        bench.fail.check(regs.region(addr) is None, f"test list: {addr:#06x} is mapped")
        err, _ = await bench.apb.write(addr, r.getrandbits(32))
        bench.fail.check(err == 1, f"write to unmapped {addr:#06x} without PSLVERR")
        await bench.read_check(addr)
    read_only = [regs.ID, regs.STATUS, regs.CFG_ERROR_LO, regs.CFG_ERROR_HI, regs.EVENTS_DECIDED,
                 regs.lane_err(7, 2), regs.item_accepted(31), regs.hot_addr(3, 5)]
    for addr in read_only:
        await bench.write(addr, r.getrandbits(32))
        await bench.read_check(addr)
    for strb in (0x0, 0x1, 0x7, 0xE):
        await bench.write(regs.lut_addr(2, 3, 0), r.getrandbits(32), strb)
        await bench.write(regs.mask_addr(9, 1), r.getrandbits(32), strb)
        await bench.write(regs.iso_addr(regs.ISO_EG, 4, 9), r.getrandbits(32), strb)
        await bench.write(regs.iso_addr(regs.ISO_TAU, 15, 15), r.getrandbits(32), strb)
    reached = {name: [a for a in unit.accesses if a[0]] for name, unit in bench.units.items()}
    reached = {name: writes for name, writes in reached.items() if writes}
    bench.fail.check(not reached, f"refused writes reached a table: {reached}")
    bench.check_banks("after refused writes")
    for addr in sorted(regs.staging_masks())[::7]:
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.fail.done()


LIVE_OUTPUTS = ("run_o", "lane_enable_o", "slot_o", "orbit_o", "spy_match_bcid_o", "spy_bcid_o")
PULSES = {regs.RESYNC: "resync_o", regs.HOT_CLEAR: "hot_clear_o", regs.SPY_CONTROL: "spy_arm_o"}


def live_expected(live):
    return dict(run_o=live[regs.CONTROL] & 1,
                lane_enable_o=live[regs.LANE_ENABLE_LO] | (live[regs.LANE_ENABLE_HI] << 32),
                slot_o=live[regs.SLOT], orbit_o=live[regs.ORBIT],
                spy_match_bcid_o=(live[regs.SPY_CONTROL] >> 1) & 1, spy_bcid_o=live[regs.SPY_BCID])


@cocotb.test()
async def live_registers_and_pulses(dut):
    """Live outputs change, and the W1P pulses are high, in the clock in which PREADY completes the write."""
    bench = await setup(dut)
    r = rng()
    history = {}

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            history[cycle_now()] = {name: resolved(getattr(dut, name)) for name in LIVE_OUTPUTS + tuple(PULSES.values())}

    watcher = cocotb.start_soon(watch())
    for _ in range(6):
        for addr in (regs.CONTROL, regs.LANE_ENABLE_LO, regs.LANE_ENABLE_HI, regs.SLOT, regs.ORBIT, regs.SPY_BCID,
                     regs.SPY_CONTROL):
            before = live_expected(bench.model.live)
            data = r.getrandbits(32) & (~regs.SPY_CONTROL_ARM if addr == regs.SPY_CONTROL else 0xFFFFFFFF)
            err, done = await bench.write(addr, data, r.choice([0xF, 0xF, 0x1, 0x3]))
            after = live_expected(bench.model.live)
            await skip(dut, 1)
            for name in LIVE_OUTPUTS:
                bench.fail.check(history[done - 1][name] == before[name] and history[done][name] == after[name],
                                 f"{name} around the write of {addr:#06x} done at {done}: "
                                 f"{history[done - 1][name]:#x} then {history[done][name]:#x}, "
                                 f"expected {before[name]:#x} then {after[name]:#x}")
            await bench.read_check(addr)
    for addr, name in PULSES.items():
        first = cycle_now()
        keep = bench.model.live.get(regs.SPY_CONTROL, 0) & regs.SPY_CONTROL_MODE if addr == regs.SPY_CONTROL else 0
        await bench.write(addr, keep)
        await bench.write(addr, 0xFFFFFFFE & ~regs.SPY_CONTROL_MODE | keep)
        await bench.write(addr, 1 | keep, strb=0xE)
        await skip(dut, 3)
        seen = [c for c in range(first, cycle_now() + 1) if history.get(c, {}).get(name)]
        bench.fail.check(not seen, f"{name} pulsed at {seen} for writes without bit 0 in byte 0")
        err, done = await bench.write(addr, 1 | keep)
        await skip(dut, 4)
        seen = [c for c in range(done - 4, cycle_now() + 1) if history.get(c, {}).get(name)]
        bench.fail.check(seen == [done], f"{name} high at {seen}, write completed at {done}")
        await bench.read_check(addr)
    watcher.cancel()
    bench.check_wait_states()
    bench.fail.done()


@cocotb.test()
async def spy_registers(dut):
    """Spy status and event read live, SPY_DATA reads advance SPY_ADDR and wrap, a SPY_DATA write is refused."""
    bench = await setup(dut)
    r = rng()
    await bench.read_check(regs.SPY_STATUS)
    await bench.read_check(regs.SPY_EVENT)
    for _ in range(4):
        bench.set_spy_inputs(r.randint(0, 1), r.randint(0, 1), r.getrandbits(12), r.getrandbits(16))
        await skip(dut, 2)
        await bench.read_check(regs.SPY_STATUS)
        await bench.read_check(regs.SPY_EVENT)
    spy = bench.units["spy"]
    for address in range(regs.SPY_WORDS):
        spy.memory[address] = r.getrandbits(32)
    starts = (0, 63, 3584, 3588, 4094, 4095, 4098, regs.SPY_WORDS - 2)
    for start_addr in starts:
        await bench.write(regs.SPY_ADDR, start_addr)
        for _ in range(4):
            await bench.read_check(regs.SPY_DATA)
        await bench.read_check(regs.SPY_ADDR)
    await bench.write(regs.SPY_DATA, r.getrandbits(32))
    await bench.read_check(regs.SPY_ADDR)
    reads = [a for a in spy.accesses if not a[0]]
    bench.fail.check(all(not a[0] for a in spy.accesses), "a write reached the spy buffer")
    want = [a % regs.SPY_WORDS for s in starts for a in range(s, s + 4)]
    bench.fail.check([a[1] for a in reads] == want, f"spy reads at {[a[1] for a in reads]}, expected {want}")
    bench.check_wait_states()
    bench.fail.done()


@cocotb.test()
async def commit_idle(dut):
    """Commits with no event in flight: copy within 2 clocks, banks alternate, staging unchanged."""
    bench = await setup(dut)
    r = rng()
    await bench.write(regs.COMMIT, 0)
    await bench.write(regs.COMMIT, 1, strb=0xE)
    await skip(dut, 4)
    bench.fail.check(not bench.copies, "COMMIT write without bit 0 in byte 0 made a copy")
    for k in range(4):
        s = random_settings(r)
        for addr, value in regs.settings_writes(s, regs.settings_from_staging(bench.model.staging)):
            await bench.write(addr, value)
        copies_before = len(bench.copies)
        done = await bench.commit()
        rdata, err = await bench.apb.read(regs.COMMIT)
        bench.fail.check(rdata == 0, f"COMMIT reads {rdata} in the transfer after the COMMIT write to a free bank")
        await skip(dut, 4)
        bench.fail.check(len(bench.copies) == copies_before + 1, "no copy for the commit")
        bench.check_banks(f"commit {k}")
        await bench.read_check(regs.STATUS)
        await bench.read_check(regs.COMMIT)
        await bench.read_check(regs.CFG_ERROR_LO)
        await bench.read_check(regs.CFG_ERROR_HI)
    bench.fail.done()


@cocotb.test()
async def commit_under_traffic(dut):
    """Two commits back to back under traffic: the second pends, staging writes wait and miss the copy."""
    bench = await setup(dut)
    r = rng()
    traffic = cocotb.start_soon(bench.traffic_loop(70 if long_run() else 30, stats=False))
    waited = []
    pended = 0
    for k in range(12 if long_run() else 5):
        await skip(dut, r.randint(0, 160))
        for addr, value in regs.settings_writes(random_settings(r), regs.settings_from_staging(bench.model.staging))[:40]:
            await bench.write(addr, value)
        await bench.commit()
        while bench.model.pending:
            await skip(dut, 1)
        # the bank just left still has events in flight, so this commit pends
        for addr, value in regs.settings_writes(random_settings(r), regs.settings_from_staging(bench.model.staging))[:5]:
            await bench.write(addr, value)
        copies_before = len(bench.copies)
        await bench.commit()
        rdata, err, waits, _ = await bench.apb.transfer(regs.COMMIT, False)
        bench.fail.check(waits == READ_WAITS, f"read waited {waits} clocks under a pending commit")
        if len(bench.copies) == copies_before:
            _, err, waits, _ = await bench.apb.transfer(regs.ID, True, 1)
            bench.fail.check(err == 1 and waits == WRITE_WAITS, f"error under a pending commit: PSLVERR {err} "
                                                                f"after {waits} wait clocks")
        if len(bench.copies) == copies_before:
            pended += 1
            bench.fail.check(rdata == 1, "COMMIT reads 0 while the copy is still pending")
        addr = regs.bucket_reg(r.randint(0, 32), 1)
        value = r.getrandbits(24)
        _, err, waits, wdone = await bench.apb.transfer(addr, True, value)
        bench.fail.check(len(bench.copies) > copies_before, "staging write completed before the commit copy")
        if len(bench.copies) > copies_before:
            bench.fail.check(wdone >= bench.copies[copies_before], f"staging write done at {wdone}, copy at "
                                                                   f"{bench.copies[copies_before]}")
        bench.model.write(addr, value, 0xF)
        waited.append(waits)
        await bench.read_check(addr)
    await traffic
    await bench.quiet()
    bench.check_banks("end of traffic")
    dut._log.info(f"{pended} commits pended, staging writes behind them waited {waited} clocks, "
                  f"copies seen {bench.copy_delays} clocks after their bank was free")
    bench.fail.check(pended > 0, "no commit pended")
    bench.fail.done()


@cocotb.test()
async def commit_while_pending(dut):
    """A second COMMIT waits for the first copy and then starts a commit of its own."""
    bench = await setup(dut)
    r = rng()
    traffic = cocotb.start_soon(bench.traffic_loop(8, stats=False))
    await skip(dut, 60)
    for addr, value in regs.settings_writes(random_settings(r))[:30]:
        await bench.write(addr, value)
    await bench.commit()
    _, err, waits, done = await bench.apb.transfer(regs.COMMIT, True, 1)
    bench.fail.check(len(bench.copies) >= 1 and done >= bench.copies[0], "second COMMIT completed before the copy")
    bench.model.pending = True
    bench.commit_requests.append(done)
    await traffic
    await bench.quiet()
    await skip(dut, 200)
    bench.fail.check(len(bench.copies) == 2, f"{len(bench.copies)} copies for two commits")
    bench.check_banks("after two commits")
    bench.fail.done()


@cocotb.test()
async def cfg_error_depth_rule(dut):
    """Depth 1,510 and 1,511 with cost 1,500 and credit 12, and larger costs per tower."""
    bench = await setup(dut)
    r = rng()
    cases = []
    s = Settings()
    s.cost_base = 1500
    for b in s.bucket:
        b.credit, b.depth = 12, 1511
    cases.append(s.copy())
    s.bucket[GLOBAL_BUCKET].depth = 1510
    s.bucket[0].depth = 1510
    s.bucket[31].depth = 1510
    cases.append(s.copy())
    s.cost_per_tower = 255
    s.cost_base = 65535
    for b in s.bucket:
        b.credit, b.depth = 65535, 65535 + 255 * N_TOWERS - 1 + 65535
    s.bucket[7].depth -= 1
    cases.append(s.copy())
    for _ in range(5):
        t = random_settings(r)
        for b in t.bucket:
            b.depth = max(0, min(t.max_cost() - 1 + b.credit + r.randint(-2, 1), (1 << 24) - 1))
        cases.append(t)
    for case in cases:
        for addr, value in regs.settings_writes(case, regs.settings_from_staging(bench.model.staging)):
            await bench.write(addr, value)
        await bench.commit()
        await skip(dut, 6)
        got_lo = await bench.read_check(regs.CFG_ERROR_LO)
        got_hi = await bench.read_check(regs.CFG_ERROR_HI)
        dut._log.info(f"CFG_ERROR {got_hi:01x}_{got_lo:08x}, model {case.cfg_error():09x}")
    bench.fail.done()


@cocotb.test()
async def counters(dut):
    """Counters from random events, read when quiet, then COUNTER_CLEAR against increments in its clock."""
    bench = await setup(dut)
    r = rng()
    await bench.traffic_loop(40 if long_run() else 12)
    await bench.quiet()
    for addr in regs.counter_addresses():
        await bench.read_check(addr)

    # drops on every clock across the clear: those before its completion clock are cleared
    pulses = []

    async def drops():
        for _ in range(40):
            await RisingEdge(dut.clk_i)
            dut.dropped_i.value = 1
            pulses.append(cycle_now())
        await RisingEdge(dut.clk_i)
        dut.dropped_i.value = 0

    task = cocotb.start_soon(drops())
    await skip(dut, 8)
    err, done = await bench.write(regs.COUNTER_CLEAR, 1)
    await task
    await skip(dut, 4)
    bench.model.clear_counters()
    bench.model.count(regs.RECORDS_DROPPED, sum(1 for c in pulses if c >= done))
    dut._log.info(f"clear completed at {done}, drops from {pulses[0]} to {pulses[-1]}")
    for addr in regs.counter_addresses():
        await bench.read_check(addr)
    bench.fail.done()


@cocotb.test()
async def table_windows(dut):
    """LUT, mask and hot windows: unit addresses, data, waits for INIT_DONE and refusals."""
    bench = await setup(dut)
    r = rng()
    # accesses wait while INIT_DONE is low
    set_init_done(dut, 0)
    for addr, strb in ((regs.lut_addr(1, 2, 0), 0x3), (regs.hot_addr(4, 4), 0xF), (regs.mask_addr(0, 3), 0xF)):
        await bench.write(addr, 0x1234, strb)
    bench.check_wait_states()
    task = cocotb.start_soon(bench.apb.transfer(regs.lut_addr(5, 7, 1), True, 0xBEEF))
    await skip(dut, 30)
    bench.fail.check(not task.done() and not bench.units["lut"].accesses, "table access before INIT_DONE")
    set_init_done(dut, 1)
    await task
    bench.fail.check(bench.units["lut"].accesses[-1:] == [(1, regs.lut_table_addr(5, 7, 1), 0xBEEF)],
                     f"LUT write seen as {bench.units['lut'].accesses}")
    expected = {"lut": [], "mask": [], "hot": []}
    expected["lut"].append((1, regs.lut_table_addr(5, 7, 1), 0xBEEF))
    for _ in range(60):
        kind = r.choice(["lut", "mask", "hot"])
        if kind == "lut":
            bin_, etbin, k = r.randint(0, 15), r.randint(0, 31), r.randint(0, 1)
            addr, unit_addr = regs.lut_addr(bin_, etbin, k), regs.lut_table_addr(bin_, etbin, k)
        elif kind == "mask":
            row, w = r.choice([0, ROW_LAST, r.randint(0, ROW_LAST)]), r.randint(0, 2)
            addr, unit_addr = regs.mask_addr(row, w), 4 * row + w
        else:
            row, phi = r.choice([0, ROW_LAST, r.randint(0, ROW_LAST)]), r.randint(0, N_PHI - 1)
            addr, unit_addr = regs.hot_addr(row, phi), 128 * row + phi
        unit = bench.units[kind]
        if kind != "hot" and r.random() < 0.5:
            value = r.getrandbits(32)
            err, _ = await bench.apb.write(addr, value)
            bench.fail.check(err == 0, f"write {addr:#06x} refused")
            expected[kind].append((1, unit_addr, value))
        else:
            unit.memory[unit_addr] = unit.memory.get(unit_addr, r.getrandbits(32))
            rdata, err = await bench.apb.read(addr)
            bench.fail.check(err == 0 and rdata == unit.memory[unit_addr],
                             f"read {addr:#06x}: {rdata:#x} err {err}, unit holds {unit.memory[unit_addr]:#x}")
            expected[kind].append((0, unit_addr, None))
    for kind in expected:
        bench.fail.check(bench.units[kind].accesses == expected[kind], f"{kind} accesses differ from the APB ones")
    bench.fail.done()


@cocotb.test()
async def status_inputs(dut):
    """STATUS follows INIT_DONE (both table flags), LOCKED and SEARCHING from the units."""
    bench = await setup(dut)
    for init_done, locked, searching in ((0, 0, 0), (1, 0, 1), (1, 1, 0), (0, 1, 1), (1, 1, 1)):
        set_init_done(dut, init_done)
        dut.locked_i.value = locked
        dut.searching_i.value = searching
        await skip(dut, 2)
        await bench.read_check(regs.STATUS)
    for cond, calib in ((1, 0), (0, 1), (1, 1)):
        set_init_done(dut, cond, calib)
        await skip(dut, 2)
        await bench.read_check(regs.STATUS)
    set_init_done(dut, 1)
    bench.fail.done()


# ELECTRON, PHOTON AND TAU SETTINGS
def candidate_registers():
    """Every staging register added for the candidates, by name."""
    out = {"EG_SEED_THRESHOLD": regs.EG_SEED_THRESHOLD, "TAU_SEED_THRESHOLD": regs.TAU_SEED_THRESHOLD,
           "EG_HAD_FRAC_MAX": regs.EG_HAD_FRAC_MAX, "EG_FG_VETO": regs.EG_FG_VETO}
    for i in range(32):
        out[f"ITEM_CLUSTER[{i}]"] = regs.item_cluster_reg(i)
    for c in range(8):
        out[f"EG_COND[{c}]"] = regs.eg_cond(c)
        out[f"TAU_COND[{c}]"] = regs.tau_cond(c)
    return out


# reset value and implemented bits of each, as the interface note lists them
CANDIDATE_RESETS = {"EG_SEED_THRESHOLD": (0x0, 0x3FF), "TAU_SEED_THRESHOLD": (0x0, 0x3FF),
                    "EG_HAD_FRAC_MAX": (0x7, 0x7), "EG_FG_VETO": (0x0, 0x1), "ITEM_CLUSTER": (0x0, 0xF7F73),
                    "EG_COND": (0x3F000000, 0x3F3FBFFF), "TAU_COND": (0x3F000000, 0x3F3FBFFF)}


def random_candidate_fields(r, s):
    """Random values in every candidate field of a settings set."""
    s.eg_seed_threshold, s.tau_seed_threshold = r.getrandbits(10), r.getrandbits(10)
    s.eg_had_frac_max, s.eg_fg_veto = r.getrandbits(3), r.getrandbits(1)
    for item in s.item:
        item.use_eg, item.eg_sel, item.eg_min = r.getrandbits(1), r.getrandbits(3), r.getrandbits(4)
        item.use_tau, item.tau_sel, item.tau_min = r.getrandbits(1), r.getrandbits(3), r.getrandbits(4)
    for cond in s.eg_cond + s.tau_cond:
        cond.et, cond.iso = r.choice([0, 16383, r.getrandbits(14)]), r.getrandbits(1)
        cond.eta_min, cond.eta_max = r.getrandbits(6), r.getrandbits(6)
    return s


@cocotb.test()
async def candidate_register_resets_and_masks(dut):
    """New staging registers: reset values, implemented bits, byte strobes, and nothing reaches the banks."""
    bench = await setup(dut)
    r = rng()
    named = candidate_registers()
    for name, addr in named.items():
        reset, mask = CANDIDATE_RESETS[name.split("[")[0]]
        bench.fail.check(regs.staging_masks()[addr] == mask, f"test table: {name} mask")
        got = await bench.read_check(addr)
        bench.fail.check(got == reset, f"{name} at {addr:#06x} reads {got:#010x} after reset, note gives {reset:#010x}")
    for name, addr in named.items():
        await bench.write(addr, 0xFFFFFFFF)
        await bench.read_check(addr)
        await bench.write(addr, 0)
        await bench.read_check(addr)
    for name, addr in named.items():
        await bench.write(addr, r.getrandbits(32), r.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x6, 0x9, 0x0]))
    for name, addr in named.items():
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.check_banks("candidate staging writes without commit")
    bench.fail.done()


@cocotb.test()
async def item_cluster_hole_mapped(dut):
    """0x140C + 0x10 * i, unmapped in version 1.0, is ITEM_CLUSTER[i]; 0x138C + 0x10 * c stays a hole."""
    bench = await setup(dut)
    r = rng()
    for i in (0, 5, 17, 31):
        addr = 0x140C + 0x10 * i
        rdata, err = await bench.apb.read(addr)
        bench.fail.check(err == 0 and rdata == 0, f"{addr:#06x} read after reset: {rdata:#x}, PSLVERR {err}")
        value = r.getrandbits(32)
        err, _ = await bench.apb.write(addr, value)
        bench.model.write(addr, value, 0xF)
        bench.fail.check(err == 0, f"write to ITEM_CLUSTER[{i}] at {addr:#06x} answered with PSLVERR")
        rdata = await bench.read_check(addr)
        bench.fail.check(rdata == value & 0xF7F73, f"ITEM_CLUSTER[{i}] reads {rdata:#x} after writing {value:#x}")
        # the neighbours in the item record are unchanged
        for field_index in range(3):
            await bench.read_check(regs.item_reg(i, field_index))
    for c in (0, 3, 7):
        err, _ = await bench.apb.write(0x138C + 0x10 * c, r.getrandbits(32))
        bench.fail.check(err == 1, f"write to the hole {0x138C + 0x10 * c:#06x} without PSLVERR")
        await bench.read_check(0x138C + 0x10 * c)
    bench.check_wait_states()
    bench.fail.done()


@cocotb.test()
async def candidate_settings_banks(dut):
    """Candidate fields written over APB reach both banks of the unit settings ports in the model's packing at the commit."""
    bench = await setup(dut)
    r = rng()
    for k in range(4):
        target = random_candidate_fields(r, regs.settings_from_staging(bench.model.staging))
        if k == 3:
            # every field at its largest value
            for cond in target.eg_cond + target.tau_cond:
                cond.et, cond.iso, cond.eta_min, cond.eta_max = 16383, 1, 63, 63
            for item in target.item:
                item.use_eg = item.use_tau = 1
                item.eg_sel = item.tau_sel = 7
                item.eg_min = item.tau_min = 15
            target.eg_seed_threshold = target.tau_seed_threshold = 1023
            target.eg_had_frac_max, target.eg_fg_veto = 7, 1
        writes = regs.settings_writes(target, regs.settings_from_staging(bench.model.staging))
        r.shuffle(writes)
        for addr, value in writes:
            await bench.write(addr, value)
        bench.fail.check(regs.settings_from_staging(bench.model.staging) == target, "test: staging model")
        copies = len(bench.copies)
        await bench.commit()
        await skip(dut, 4)
        bench.fail.check(len(bench.copies) == copies + 1, f"commit {k}: no copy")
        bench.check_banks(f"commit {k}")
        banks = unpack_settings(dut)
        active = resolved(dut.active_bank_o)
        got = banks[active]
        for name in ("eg_seed_threshold", "tau_seed_threshold", "eg_had_frac_max", "eg_fg_veto"):
            bench.fail.check(getattr(got, name) == getattr(target, name),
                             f"commit {k}: bank {active} {name} {getattr(got, name)}, written {getattr(target, name)}")
        for kind in ("eg_cond", "tau_cond"):
            for c in range(8):
                bench.fail.check(getattr(got, kind)[c] == getattr(target, kind)[c],
                                 f"commit {k}: bank {active} {kind}[{c}] {getattr(got, kind)[c]}, "
                                 f"written {getattr(target, kind)[c]}")
        for i in range(32):
            fields = ("use_eg", "eg_sel", "eg_min", "use_tau", "tau_sel", "tau_min")
            g = tuple(getattr(got.item[i], f) for f in fields)
            w = tuple(getattr(target.item[i], f) for f in fields)
            bench.fail.check(g == w, f"commit {k}: bank {active} item {i} {dict(zip(fields, g))}, written {w}")
    bench.fail.done()


@cocotb.test()
async def isolation_windows(dut):
    """e/gamma and tau isolation windows: table addresses and data, last write read back, waits and refusals."""
    bench = await setup(dut)
    r = rng()
    unit = bench.units["iso"]
    unit.delay = (0, 9)

    # waits for INIT_DONE, while refusals answer at once
    set_init_done(dut, 0)
    for strb in (0x0, 0x3, 0xE):
        await bench.write(regs.iso_addr(regs.ISO_TAU, 1, 2), 0x1234, strb)
    bench.check_wait_states()
    pending = [cocotb.start_soon(bench.apb.transfer(regs.iso_addr(regs.ISO_EG, 3, 7), True, 0x00C0FFEE))]
    await skip(dut, 30)
    bench.fail.check(not pending[0].done() and not unit.accesses, "isolation write before INIT_DONE")
    set_init_done(dut, 1)
    await pending[0]
    set_init_done(dut, 0)
    pending = cocotb.start_soon(bench.apb.transfer(regs.iso_addr(regs.ISO_EG, 3, 7), False))
    await skip(dut, 30)
    bench.fail.check(not pending.done() and len(unit.accesses) == 1, "isolation read before INIT_DONE")
    set_init_done(dut, 1)
    rdata, err, _, _ = await pending
    bench.fail.check(err == 0 and rdata == 0xFFEE, f"read after INIT_DONE: {rdata:#x}, PSLVERR {err}, "
                                                   "last write 0xC0FFEE (threshold 0xFFEE)")
    expected = [(1, regs.iso_table_addr(regs.ISO_EG, 3, 7), 0xFFEE), (0, regs.iso_table_addr(regs.ISO_EG, 3, 7), None)]

    # every entry of both tables once, then random reads and writes
    written = {regs.iso_table_addr(regs.ISO_EG, 3, 7): 0xFFEE}
    entries = [(kind, eta, et) for kind in (regs.ISO_EG, regs.ISO_TAU) for eta in range(16) for et in range(16)]
    r.shuffle(entries)
    plan = [("read", e) for e in r.sample(entries, 24)] + [("write", e) for e in entries]
    plan += [(r.choice(["read", "write", "read"]), r.choice(entries)) for _ in range(200 if long_run() else 80)]
    plan += [("read", e) for e in entries]
    for op, (kind, eta, et) in plan:
        addr, table = regs.iso_addr(kind, eta, et), regs.iso_table_addr(kind, eta, et)
        if op == "write":
            value = r.choice([0, 0xFFFF, 0xFFFE, r.getrandbits(16), r.getrandbits(32)])
            rdata, err, waits, done = await bench.apb.transfer(addr, True, value)
            written[table] = value & regs.ISO_THRESHOLD_MASK
            expected.append((1, table, value & regs.ISO_THRESHOLD_MASK))
        else:
            rdata, err, waits, done = await bench.apb.transfer(addr, False)
            want = written.get(table, regs.ISO_RESET)
            bench.fail.check(rdata == want, f"{op} {addr:#06x}: {rdata:#x}, last write gives {want:#x}")
            expected.append((0, table, None))
        bench.fail.check(err == 0, f"{op} {addr:#06x}: PSLVERR")
        # the transfer completes only after the unit's ack
        bench.fail.check(unit.acks and done > unit.acks[-1], f"{op} {addr:#06x}: PREADY at {done}, "
                                                             f"ack driven after {unit.acks[-1:]}")
    seen = [(w, a, None if d is None else d & regs.ISO_THRESHOLD_MASK) for w, a, d in unit.accesses]
    bench.fail.check(len(seen) == len(expected), f"{len(seen)} isolation table accesses, {len(expected)} APB ones")
    for n, (got, want) in enumerate(zip(seen, expected)):
        if not bench.fail.check(got == want, f"isolation access {n}: {got}, expected {want} (write, table address, "
                                              "threshold)"):
            break
    others = {name: u.accesses for name, u in bench.units.items() if name != "iso" and u.accesses}
    bench.fail.check(not others, f"isolation accesses reached other tables: {others}")
    bench.fail.done()


@cocotb.test()
async def table_windows_mixed(dut):
    """LUT, mask and both isolation windows in random order: each access on its own port, one port at a time."""
    bench = await setup(dut)
    r = rng()
    busy = []

    async def watch_ports():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            active = [name for name, u in bench.units.items() if unpack_fields(TBL_REQ_SPEC, resolved(u.req))["req"]]
            if len(active) > 1:
                busy.append((cycle_now(), active))

    watcher = cocotb.start_soon(watch_ports())
    expected = {"lut": [], "mask": [], "iso": []}
    for _ in range(120):
        kind = r.choice(["lut", "mask", "iso", "iso"])
        if kind == "lut":
            bin_, etbin, k = r.randint(0, 15), r.randint(0, 31), r.randint(0, 1)
            addr, unit_addr = regs.lut_addr(bin_, etbin, k), regs.lut_table_addr(bin_, etbin, k)
        elif kind == "mask":
            row, w = r.choice([0, ROW_LAST, r.randint(0, ROW_LAST)]), r.randint(0, 2)
            addr, unit_addr = regs.mask_addr(row, w), 4 * row + w
        else:
            which, eta, et = r.randint(0, 1), r.randint(0, 15), r.randint(0, 15)
            addr, unit_addr = regs.iso_addr(which, eta, et), regs.iso_table_addr(which, eta, et)
        unit = bench.units[kind]
        if r.random() < 0.5:
            value = r.getrandbits(32)
            err, _ = await bench.apb.write(addr, value)
            bench.fail.check(err == 0, f"write {addr:#06x} refused")
            expected[kind].append((1, unit_addr, value & ((1 << unit.width) - 1)))
        else:
            rdata, err = await bench.apb.read(addr)
            want = unit.memory.get(unit_addr, unit.default)
            bench.fail.check(err == 0 and rdata == want,
                             f"read {addr:#06x}: {rdata:#x} err {err}, unit holds {want:#x}")
            expected[kind].append((0, unit_addr, None))
    watcher.cancel()
    for kind in expected:
        unit = bench.units[kind]
        seen = [(w, a, None if d is None else d & ((1 << unit.width) - 1)) for w, a, d in unit.accesses]
        bench.fail.check(seen == expected[kind], f"{kind} accesses differ from the APB ones")
    bench.fail.check(not busy, f"two table ports requested at once: {busy[:5]}")
    bench.fail.done()


@cocotb.test()
async def id_version(dut):
    """ID reads 0x56590104, block 'VY' and version 1.4, and refuses writes."""
    bench = await setup(dut)
    want = REG_PKG.params["ID_VALUE"]
    bench.fail.check(want == regs.ID_VALUE == 0x56590104, f"test: ID {want:#010x} in the package, "
                                                           f"{regs.ID_VALUE:#010x} in the model")
    rdata, err = await bench.apb.read(regs.ID)
    bench.fail.check(err == 0 and rdata == want, f"ID reads {rdata:#010x}, PSLVERR {err}")
    bench.fail.check((rdata >> 16, (rdata >> 8) & 0xFF, rdata & 0xFF) == (0x5659, 1, 4), "ID fields")
    err, _ = await bench.apb.write(regs.ID, 0)
    bench.fail.check(err == 1, "write to ID without PSLVERR")
    rdata, err = await bench.apb.read(regs.ID)
    bench.fail.check(rdata == want, f"ID reads {rdata:#010x} after a write")
    bench.fail.done()


# VERSION 1.2 REGISTERS
@cocotb.test()
async def seed_row_registers(dut):
    """SEED_ROW_MIN and SEED_ROW_MAX reset to 0 and 63, hold 6 bits, and reach the jet finder bank at
    the commit, the minimum above the maximum included."""
    bench = await setup(dut)
    r = rng()
    addrs = (REG_PKG.params["REG_SEED_ROW_MIN"], REG_PKG.params["REG_SEED_ROW_MAX"])
    bench.fail.check(addrs == (regs.SEED_ROW_MIN, regs.SEED_ROW_MAX), "test: model addresses differ from the package")
    for addr, want in zip(addrs, (0, ROW_LAST)):
        got = await bench.read_check(addr)
        bench.fail.check(got == want, f"{addr:#06x} reads {got} after reset, expected {want}")
    banks = unpack_settings(dut)
    bench.fail.check(all((b.seed_row_min, b.seed_row_max) == (0, ROW_LAST) for b in banks),
                     "seed rows of the banks after reset")
    cases = [(4, 59), (0, 0), (ROW_LAST, ROW_LAST), (3, 4), (59, 60), (40, 20), (ROW_LAST, 0)]
    cases += [(r.randint(0, ROW_LAST), r.randint(0, ROW_LAST)) for _ in range(3)]
    for low, high in cases:
        await bench.write(addrs[0], low | (r.getrandbits(26) << 6), r.choice([0xF, 0x1]))
        await bench.write(addrs[1], high | (r.getrandbits(26) << 6), 0xF)
        for addr in addrs:
            await bench.read_check(addr)
        await bench.commit()
        await skip(dut, 4)
        bench.check_banks(f"seed rows {low}, {high}")
        got = unpack_settings(dut)[resolved(dut.active_bank_o)]
        bench.fail.check((got.seed_row_min, got.seed_row_max) == (low, high),
                         f"finder bank holds seed rows {got.seed_row_min}, {got.seed_row_max}, written {low}, {high}")
    bench.check_wait_states()
    bench.fail.done()


@cocotb.test()
async def row_windows_every_row(dut):
    """Mask window of rows 0 to 63 (up to 0x23FF) and hot window of rows 0 to 63 (up to 0xFF1C) reach
    their units at row * 4 + w and row * 128 + phi, with word 3 and phi 72 to 127 refused."""
    bench = await setup(dut)
    r = rng()
    expected = {"mask": [], "hot": []}
    rows = [0, 1, 3, 4, 31, 32, 59, 60, ROW_LAST]
    for row in rows:
        for w in range(3):
            value = r.getrandbits(32)
            err, _ = await bench.apb.write(regs.mask_addr(row, w), value)
            bench.fail.check(err == 0, f"mask row {row} word {w} refused")
            expected["mask"].append((1, 4 * row + w, value))
            unit = bench.units["mask"]
            unit.memory[4 * row + w] = value
            rdata, err = await bench.apb.read(regs.mask_addr(row, w))
            bench.fail.check(err == 0 and rdata == value, f"mask row {row} word {w} reads {rdata:#x} err {err}")
            expected["mask"].append((0, 4 * row + w, None))
        for phi in (0, 1, N_PHI - 1):
            unit = bench.units["hot"]
            unit.memory[128 * row + phi] = r.getrandbits(9)
            rdata, err = await bench.apb.read(regs.hot_addr(row, phi))
            bench.fail.check(err == 0 and rdata == unit.memory[128 * row + phi],
                             f"hot ({row}, {phi}) reads {rdata:#x} err {err}")
            expected["hot"].append((0, 128 * row + phi, None))
    bench.fail.check(regs.hot_addr(ROW_LAST, N_PHI - 1) == 0xFF1C and regs.mask_addr(ROW_LAST, 2) == 0x23F8,
                     "test: window addresses of the last row")
    for addr in (0x200C, 0x23FC, 0x2400, 0x8000 + 4 * N_PHI, 0xFF20, 0xFFFC):
        err, _ = await bench.apb.write(addr, r.getrandbits(32))
        bench.fail.check(err == 1, f"write to {addr:#06x} without PSLVERR")
        await bench.read_check(addr)
    for kind in expected:
        got = [(w, a, d) for w, a, d in bench.units[kind].accesses]
        bench.fail.check(got == expected[kind], f"{kind} accesses {got[:4]}..., expected {expected[kind][:4]}...")
    bench.fail.done()


@cocotb.test()
async def cfg_error_every_tower(dut):
    """The configuration-error rule with 4,608 towers: a depth of COST_BASE + COST_PER_TOWER * 4,608 - 1 +
    credit is legal and one less is an error, for several costs per tower and credits."""
    bench = await setup(dut)
    for base, per_tower, credit in ((0, 1, 0), (1500, 1, 12), (100, 2, 7), (65535, 255, 65535), (7, 13, 1)):
        s = regs.settings_from_staging(bench.model.staging)
        s.cost_base, s.cost_per_tower = base, per_tower
        limit = base + per_tower * N_TOWERS - 1 + credit
        for k, b in enumerate(s.bucket):
            b.credit = credit
            b.depth = limit - (k % 3 == 1)
        bench.fail.check(s.cfg_error() == sum(1 << k for k in range(len(s.bucket)) if k % 3 == 1),
                         f"test: model CFG_ERROR {s.cfg_error():#x} for cost {base} + {per_tower} per tower")
        for addr, value in regs.settings_writes(s, regs.settings_from_staging(bench.model.staging)):
            await bench.write(addr, value)
        await bench.commit()
        await skip(dut, 6)
        await bench.read_check(regs.CFG_ERROR_LO)
        await bench.read_check(regs.CFG_ERROR_HI)
    bench.fail.done()


@cocotb.test()
async def init_done_after_both_flags(dut):
    """init_done_o and STATUS.INIT_DONE rise in the clock after the later of the two table flags of the
    units, neither flag alone sets them, and a table access raised before waits for them."""
    drive_idle(dut)
    set_init_done(dut, 0)
    await start(dut)
    bench = Bench(dut)
    seen = {}

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            seen[cycle_now()] = resolved(dut.init_done_o)

    watcher = cocotb.start_soon(watch())
    task = cocotb.start_soon(bench.apb.transfer(regs.lut_addr(3, 4, 0), True, 0x55))
    await skip(dut, 10)
    dut.cond_init_done_i.value = 1
    cond_at = cycle_now()
    await skip(dut, 8)
    bench.fail.check(not bench.units["lut"].accesses and not task.done(), "LUT access with one table flag low")
    dut.calib_init_done_i.value = 1
    calib_at = cycle_now()
    await task
    await skip(dut, 2)
    watcher.cancel()
    rise = min((c for c, v in seen.items() if v), default=None)
    bench.fail.check(rise == calib_at + 1, f"init_done_o rises at {rise}, the calibration flag at {calib_at} "
                                           f"(the conditioner flag at {cond_at})")
    bench.fail.check(all(v for c, v in seen.items() if rise is not None and c >= rise), "init_done_o fell")
    accesses = bench.units["lut"].accesses
    bench.fail.check(accesses == [(1, regs.lut_table_addr(3, 4, 0), 0x55)], f"LUT accesses {accesses}")
    await bench.read_check(regs.STATUS)
    bench.fail.done()


# VERSION 1.3 REGISTERS
ITEM_TOPO_BITS = 0x1 | 0x2 | 0x4 | (0x3 << 4) | (0x1F << 8) | (0x3 << 16) | (0xF << 20)
JET_MHT_COND_BITS = 0xFFFF | (0xF << 16) | (0x3 << 24)
JET_MHT_RANGE_BITS = 0x3F | (0x3F << 8) | (0x3F << 16) | (0x3F << 24)
TOPO_RANGE = (0x1800, 0x2000)


def topology_registers():
    """Every staging register of the trijet windows, jet-MHT conditions and item topology words, as
    name: (address, reset, implemented bits), from the register table of the interface note."""
    out = {}
    for i in range(32):
        out[f"ITEM_TOPO[{i}]"] = (0x1800 + 4 * i, 0, ITEM_TOPO_BITS)
    for t in range(4):
        out[f"TRIJET_M2_LOW[{t}]"] = (0x1880 + 0x10 * t, 0, 0xFFFFFF)
        out[f"TRIJET_M2_HIGH[{t}]"] = (0x1884 + 0x10 * t, 0xFFFFFF, 0xFFFFFF)
        out[f"TRIJET_ET_MIN[{t}]"] = (0x1888 + 0x10 * t, 0, 0xFFFF)
        out[f"TRIJET_DETA_MAX[{t}]"] = (0x188C + 0x10 * t, 95, 0x7F)
    for c in range(4):
        out[f"JET_MHT_COND[{c}]"] = (0x18C0 + 8 * c, 0x000C0000, JET_MHT_COND_BITS)
        out[f"JET_MHT_RANGE[{c}]"] = (0x18C4 + 8 * c, 0x24003F00, JET_MHT_RANGE_BITS)
    return out


def check_topology_table(fail):
    """The test's table against the register package and the model."""
    params = REG_PKG.params
    bases = (params.get("REG_ITEM_TOPO_BASE"), params.get("REG_TRIJET_WINDOW_BASE"), params.get("REG_JET_MHT_BASE"))
    fail.check(bases == (0x1800, 0x1880, 0x18C0), f"test: register package bases {bases}")
    masks = regs.staging_masks()
    resets = regs.staging_words(Settings())
    for name, (addr, reset, bits) in topology_registers().items():
        fail.check(masks.get(addr) == bits and resets.get(addr) == reset,
                   f"test: {name} at {addr:#06x}, model mask {masks.get(addr)} reset {resets.get(addr)}, "
                   f"note {bits:#x} {reset:#x}")


def random_topology_fields(r, s, largest=False):
    """Random values in every trijet window, jet-MHT condition and item topology field."""
    for w in s.trijet_window:
        w.m2_low, w.m2_high = r.getrandbits(24), r.getrandbits(24)
        w.et_min, w.deta_max = r.getrandbits(16), r.getrandbits(7)
    for c in s.jet_mht_cond:
        c.et, c.lead, c.mht_sel = r.getrandbits(16), r.getrandbits(4), r.getrandbits(2)
        c.eta_min, c.eta_max, c.dphi_low, c.dphi_high = (r.getrandbits(6) for _ in range(4))
    for item in s.item:
        item.use_trijet, item.use_jet_mht, item.jet_mht_at_most = (r.getrandbits(1) for _ in range(3))
        item.trijet_sel, item.trijet_min = r.getrandbits(2), r.getrandbits(5)
        item.jet_mht_sel, item.jet_mht_count = r.getrandbits(2), r.getrandbits(4)
    if largest:
        for w in s.trijet_window:
            w.m2_low = w.m2_high = 0xFFFFFF
            w.et_min, w.deta_max = 0xFFFF, 0x7F
        for c in s.jet_mht_cond:
            c.et, c.lead, c.mht_sel = 0xFFFF, 15, 3
            c.eta_min = c.eta_max = c.dphi_low = c.dphi_high = 63
        for item in s.item:
            item.use_trijet = item.use_jet_mht = item.jet_mht_at_most = 1
            item.trijet_sel, item.trijet_min, item.jet_mht_sel, item.jet_mht_count = 3, 31, 3, 15
    return s


@cocotb.test()
async def topology_register_resets_and_masks(dut):
    """ITEM_TOPO, the trijet window registers and the jet-MHT condition registers: reset values, read-back of
    the implemented bits only, byte strobes, and nothing reaches the banks without a commit."""
    bench = await setup(dut)
    r = rng()
    check_topology_table(bench.fail)
    named = topology_registers()
    for name, (addr, reset, bits) in named.items():
        got = await bench.read_check(addr)
        bench.fail.check(got == reset, f"{name} at {addr:#06x} reads {got:#010x} after reset, note gives {reset:#010x}")
    for name, (addr, reset, bits) in named.items():
        await bench.write(addr, 0xFFFFFFFF)
        got = await bench.read_check(addr)
        bench.fail.check(got == bits, f"{name} reads {got:#010x} after writing all ones, implemented bits {bits:#010x}")
        await bench.write(addr, 0)
        got = await bench.read_check(addr)
        bench.fail.check(got == 0, f"{name} reads {got:#010x} after writing zero")
    for name, (addr, reset, bits) in named.items():
        await bench.write(addr, r.getrandbits(32), r.choice([0xF, 0x1, 0x2, 0x4, 0x8, 0x6, 0x9, 0x0]))
    for name, (addr, reset, bits) in named.items():
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.check_banks("topology staging writes without commit")
    bench.fail.done()


@cocotb.test()
async def topology_unmapped_holes(dut):
    """Every word of 0x1800 to 0x1FFF that the register table does not list (the topology registers and, from
    version 1.4, the three pile-up area tables are listed), and unaligned addresses among the registers, answer
    with PSLVERR and change nothing."""
    bench = await setup(dut)
    r = rng()
    mapped = {addr for addr, _, _ in topology_registers().values()}
    mapped |= {addr for addr, _, _ in rho_registers().values() if TOPO_RANGE[0] <= addr < TOPO_RANGE[1]}
    holes = [a for a in range(*TOPO_RANGE, 4) if a not in mapped]
    bench.fail.check(len(holes) == 512 - 56 - 3 * N_ROWS, f"test: {len(holes)} holes")
    bench.fail.check({0x18E0, 0x18FC, 0x1C00, 0x1FFC} <= set(holes), "test: holes around the area tables")
    holes += [a + r.randint(1, 3) for a in r.sample(sorted(mapped), 12)]
    for addr in holes:
        bench.fail.check(regs.region(addr) is None, f"test: {addr:#06x} mapped in the model")
    before = {addr: r.getrandbits(32) for addr in sorted(mapped)}
    for addr, value in before.items():
        await bench.write(addr, value)
    for addr in holes:
        err, _ = await bench.apb.write(addr, r.getrandbits(32), r.choice([0xF, 0x1, 0x8]))
        bench.fail.check(err == 1, f"write to unmapped {addr:#06x} without PSLVERR")
        await bench.read_check(addr)
    for addr in sorted(mapped):
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.check_banks("after writes to holes")
    bench.fail.done()


@cocotb.test()
async def topology_settings_commit(dut):
    """Trijet windows, jet-MHT conditions and item topology fields written over APB reach the bank of the
    trijet and menu settings ports at the commit, alternating banks, the largest values and a return to the
    reset values included, and the other bank keeps its own."""
    bench = await setup(dut)
    r = rng()
    for k in range(6):
        target = regs.settings_from_staging(bench.model.staging)
        if k < 5:
            random_topology_fields(r, target, largest=k == 4)
        else:
            # back to the reset values
            reset = Settings()
            target.trijet_window, target.jet_mht_cond = reset.trijet_window, reset.jet_mht_cond
            for item in target.item:
                item.use_trijet = item.trijet_sel = item.trijet_min = 0
                item.use_jet_mht = item.jet_mht_sel = item.jet_mht_at_most = item.jet_mht_count = 0
        writes = regs.settings_writes(target, regs.settings_from_staging(bench.model.staging))
        r.shuffle(writes)
        for addr, value in writes:
            await bench.write(addr, value)
        bench.fail.check(regs.settings_from_staging(bench.model.staging) == target, "test: staging model")
        copies = len(bench.copies)
        await bench.commit()
        await skip(dut, 4)
        bench.fail.check(len(bench.copies) == copies + 1, f"commit {k}: no copy")
        bench.check_banks(f"commit {k}")
        active = resolved(dut.active_bank_o)
        ports = {"trijet_settings_o": "trijet_settings_t", "menu_settings_o": "menu_settings_t"}
        for port, typ in ports.items():
            want = svpack.pack_unit_banks(typ, *bench.model.banks)
            bench.fail.check(resolved(getattr(dut, port)) == want, f"commit {k}: {port} differs from the banks")
        got = unpack_settings(dut)[active]
        bench.fail.check(got.trijet_window == target.trijet_window,
                         f"commit {k}: bank {active} trijet windows {got.trijet_window}, "
                         f"written {target.trijet_window}")
        bench.fail.check(got.jet_mht_cond == target.jet_mht_cond, f"commit {k}: bank {active} jet-MHT conditions "
                                                                  f"{got.jet_mht_cond}, written {target.jet_mht_cond}")
        fields = ("use_trijet", "trijet_sel", "trijet_min", "use_jet_mht", "jet_mht_sel", "jet_mht_at_most",
                  "jet_mht_count")
        for i in range(32):
            g = tuple(getattr(got.item[i], f) for f in fields)
            w = tuple(getattr(target.item[i], f) for f in fields)
            bench.fail.check(g == w, f"commit {k}: bank {active} item {i} {dict(zip(fields, g))}, written {w}")
    bench.fail.done()


# VERSION 1.4 REGISTERS
RHO_AREA_W = PKG.params["RHO_AREA_W"]
RHO_CAP_MAX = (1 << PKG.params["RHO_CAP_W"]) - 1
# area tables: register name, base in the interface note, settings field, unit port and its struct
RHO_AREAS = (("RHO_JET_AREA", 0x1900, "rho_jet_area", "finder_settings_o", "finder_settings_t"),
             ("RHO_EG_AREA", 0x1A00, "rho_eg_area", "cluster_settings_o", "cluster_settings_t"),
             ("RHO_TAU_AREA", 0x1B00, "rho_tau_area", "cluster_settings_o", "cluster_settings_t"))
RHO_PORTS = {"rho_settings_o": "rho_settings_t", "finder_settings_o": "finder_settings_t",
             "cluster_settings_o": "cluster_settings_t"}
RHO_FIELDS = ("rho_cap", "pu_mode", "rho_jet_area", "rho_eg_area", "rho_tau_area")


def rho_registers():
    """RHO_CAP, PU_MODE and every area entry as name: (address, reset, implemented bits), from the register
    table of the interface note."""
    out = {"RHO_CAP": (0x1290, 0, 0xF), "PU_MODE": (0x1294, 0, 0x1)}
    for name, base, _, _, _ in RHO_AREAS:
        for row in range(N_ROWS):
            out[f"{name}[{row}]"] = (base + 4 * row, 0, 0xFFFF)
    return out


def check_rho_table(fail):
    """The test's table against the register package and the model."""
    params = REG_PKG.params
    names = ("REG_RHO_CAP", "REG_PU_MODE", "REG_RHO_JET_AREA_BASE", "REG_RHO_EG_AREA_BASE", "REG_RHO_TAU_AREA_BASE")
    note = (0x1290, 0x1294, 0x1900, 0x1A00, 0x1B00)
    got = tuple(params.get(name) for name in names)
    fail.check(got == note, f"test: register package addresses {got}")
    model = (regs.RHO_CAP, regs.PU_MODE, regs.rho_jet_area(0), regs.rho_eg_area(0), regs.rho_tau_area(0))
    fail.check(model == note, f"test: model addresses {model}")
    masks = regs.staging_masks()
    resets = regs.staging_words(Settings())
    for name, (addr, reset, bits) in rho_registers().items():
        fail.check(masks.get(addr) == bits and resets.get(addr) == reset,
                   f"test: {name} at {addr:#06x}, model mask {masks.get(addr)} reset {resets.get(addr)}, "
                   f"note {bits:#x} {reset:#x}")


def rho_fields(s):
    """The pile-up settings of a settings set, as a tuple."""
    return (s.rho_cap, s.pu_mode, tuple(s.rho_jet_area), tuple(s.rho_eg_area), tuple(s.rho_tau_area))


def other_fields(s):
    """A copy of a settings set with its pile-up settings at their reset values."""
    out = s.copy()
    reset = Settings()
    for name in RHO_FIELDS:
        setattr(out, name, getattr(reset, name))
    return out


def random_rho_fields(r, s, case="random"):
    """Pile-up settings of one case: random, largest, one row at the largest area, or reset."""
    if case == "reset":
        s.rho_cap, s.pu_mode = 0, 0
        areas = [[0] * N_ROWS for _ in RHO_AREAS]
    elif case == "largest":
        s.rho_cap, s.pu_mode = RHO_CAP_MAX, 1
        areas = [[0xFFFF] * N_ROWS for _ in RHO_AREAS]
    elif case == "one_row":
        s.rho_cap, s.pu_mode = r.randint(1, RHO_CAP_MAX - 1), 1 - s.pu_mode
        areas = [[0] * N_ROWS for _ in RHO_AREAS]
        for table in areas:
            table[r.randrange(N_ROWS)] = 0xFFFF
    else:
        s.rho_cap, s.pu_mode = r.getrandbits(4), r.getrandbits(1)
        areas = [r.sample(range(1 << RHO_AREA_W), N_ROWS) for _ in RHO_AREAS]
    s.rho_jet_area, s.rho_eg_area, s.rho_tau_area = areas
    return s


def port_bank(value, typ, bank):
    width = PKG[typ].width
    return (value >> (bank * width)) & ((1 << width) - 1)


def struct_field(value, typ, field):
    shift, width = PKG[typ].offset(field)
    return (value >> shift) & ((1 << width) - 1)


def rho_from_ports(values, bank):
    """Pile-up settings of one bank as the unit ports carry them, from the field layout of the package structs.
    values maps each port of RHO_PORTS to its value."""
    units = {port: port_bank(values[port], typ, bank) for port, typ in RHO_PORTS.items()}
    out = [struct_field(units["rho_settings_o"], "rho_settings_t", "rho_cap"),
           struct_field(units["finder_settings_o"], "finder_settings_t", "pu_mode")]
    for _, _, field, port, typ in RHO_AREAS:
        out.append(tuple(unpack_array(struct_field(units[port], typ, field), N_ROWS, RHO_AREA_W)))
    return tuple(out)


def rho_port_values(dut):
    return {port: resolved(getattr(dut, port)) for port in RHO_PORTS}


def rho_differences(got, want):
    """Names of the pile-up settings that differ, with the first differing rows."""
    out = []
    for name, g, w in zip(RHO_FIELDS, got, want):
        if isinstance(w, tuple):
            rows = [row for row in range(N_ROWS) if g[row] != w[row]]
            if rows:
                out.append(f"{name} rows {rows[:4]} ({g[rows[0]]:#06x}, model {w[rows[0]]:#06x})")
        elif g != w:
            out.append(f"{name} {g}, model {w}")
    return out


@cocotb.test()
async def rho_register_resets_and_masks(dut):
    """RHO_CAP, PU_MODE and the three area tables: reset values, read-back of the implemented bits only, every
    area entry holding a value of its own, byte strobes, and nothing reaches the banks without a commit."""
    bench = await setup(dut)
    r = rng()
    check_rho_table(bench.fail)
    named = rho_registers()
    for name, (addr, reset, bits) in named.items():
        got = await bench.read_check(addr)
        bench.fail.check(got == reset, f"{name} at {addr:#06x} reads {got:#010x} after reset, note gives {reset:#010x}")
    for name, (addr, reset, bits) in named.items():
        await bench.write(addr, 0xFFFFFFFF)
    for name, (addr, reset, bits) in named.items():
        got = await bench.read_check(addr)
        bench.fail.check(got == bits, f"{name} reads {got:#010x} after writing all ones, implemented bits {bits:#010x}")

    # a value of its own in every entry, so that an entry aliased to another one reads wrong
    values = {"RHO_CAP": r.choice(range(RHO_CAP_MAX)), "PU_MODE": 0}
    for name, _, _, _, _ in RHO_AREAS:
        for row, value in enumerate(r.sample(range(0xFFFF), N_ROWS)):
            values[f"{name}[{row}]"] = value
    order = list(named)
    r.shuffle(order)
    for name in order:
        addr, reset, bits = named[name]
        await bench.write(addr, values[name] | (r.getrandbits(16) << 16))
    for name, (addr, reset, bits) in named.items():
        got = await bench.read_check(addr)
        bench.fail.check(got == values[name], f"{name} reads {got:#010x}, written {values[name]:#06x}")
    for name in ["RHO_CAP", "PU_MODE"] + r.sample(order, 20):
        addr, reset, bits = named[name]
        await bench.write(addr, r.getrandbits(32), r.choice([0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x0]))
        await bench.read_check(addr)
    bench.check_wait_states()
    bench.check_banks("pile-up staging writes without commit")
    banks = unpack_settings(dut)
    bench.fail.check(all(rho_fields(b) == rho_fields(Settings()) for b in banks), "pile-up settings of the banks "
                                                                                    "changed without a commit")
    bench.fail.done()


@cocotb.test()
async def rho_settings_banks(dut):
    """RHO_CAP, PU_MODE and every area entry written over APB reach their fields and rows of rho_settings_o,
    finder_settings_o and cluster_settings_o in the bank of the commit, alternating banks, the largest values
    and a return to the reset values included. The other bank keeps its own, and no other setting changes."""
    bench = await setup(dut)
    r = rng()

    # the same random set, pile-up settings at reset, in both banks
    base = other_fields(random_settings(r))
    for addr, value in regs.settings_writes(base):
        await bench.write(addr, value)
    for _ in range(2):
        await bench.commit()
        await skip(dut, 4)
    bench.check_banks("base settings")
    others = {port: svpack.pack_unit_banks(typ, base, base) for port, typ in UNIT_PORTS.items()
              if port not in RHO_PORTS}

    cases = ["random", "largest", "one_row", "random", "reset"]
    for k, case in enumerate(cases):
        target = random_rho_fields(r, regs.settings_from_staging(bench.model.staging), case)
        writes = regs.settings_writes(target, regs.settings_from_staging(bench.model.staging))
        r.shuffle(writes)
        for addr, value in writes:
            await bench.write(addr, value)
        bench.fail.check(regs.settings_from_staging(bench.model.staging) == target, "test: staging model")
        before = resolved(dut.active_bank_o)
        kept = rho_fields(bench.model.banks[before])
        copies = len(bench.copies)
        await bench.commit()
        await skip(dut, 4)
        bench.fail.check(len(bench.copies) == copies + 1, f"commit {k}: no copy")
        bench.check_banks(f"commit {k}")
        active = resolved(dut.active_bank_o)
        bench.fail.check(active == 1 - before, f"commit {k}: bank {active} active, {before} before the commit")
        values = rho_port_values(dut)
        for bank, want in ((active, rho_fields(target)), (1 - active, kept)):
            got = rho_from_ports(values, bank)
            wrong = rho_differences(got, want)
            bench.fail.check(not wrong, f"commit {k} ({case}): bank {bank} of the unit ports: {wrong}")
            got_others = other_fields(unpack_settings(dut)[bank])
            bench.fail.check(got_others == base, f"commit {k}: other settings of bank {bank} changed")
        for port, want in others.items():
            bench.fail.check(resolved(getattr(dut, port)) == want, f"commit {k}: {port} changed")
    bench.fail.done()


@cocotb.test()
async def rho_commit_under_traffic(dut):
    """Commits of the pile-up settings under traffic, some pending behind an event in flight: in every clock
    each bank of the three ports holds exactly the set of its latest copy, and every event sees one whole set
    from its row 0 to its decision."""
    bench = await setup(dut)
    r = rng()

    # every change of the three ports, with the clock it settled in
    await ReadOnly()
    changes = [(cycle_now(), rho_port_values(dut))]
    await RisingEdge(dut.clk_i)

    async def record(port):
        while True:
            await ValueChange(getattr(dut, port))
            await ReadOnly()
            if changes[-1][0] != cycle_now():
                changes.append((cycle_now(), rho_port_values(dut)))

    recorders = [cocotb.start_soon(record(port)) for port in RHO_PORTS]
    traffic = cocotb.start_soon(bench.traffic_loop(48 if long_run() else 24, stats=False))
    pended = 0
    for k in range(8 if long_run() else 4):
        await skip(dut, r.randint(0, 120))
        target = random_rho_fields(r, regs.settings_from_staging(bench.model.staging),
                                   "largest" if k == 1 else "random")
        writes = regs.settings_writes(target, regs.settings_from_staging(bench.model.staging))
        for addr, value in [w for w in writes if w[0] in (regs.RHO_CAP, regs.PU_MODE)] + r.sample(writes, 24):
            await bench.write(addr, value)
        await bench.commit()
        while bench.model.pending:
            await skip(dut, 1)

        # the bank just left still has events in flight, so this commit pends
        target = random_rho_fields(r, regs.settings_from_staging(bench.model.staging), r.choice(["one_row", "random"]))
        writes = regs.settings_writes(target, regs.settings_from_staging(bench.model.staging))
        for addr, value in [w for w in writes if w[0] == regs.PU_MODE] + r.sample(writes, 4):
            await bench.write(addr, value)
        copies = len(bench.copies)
        await bench.commit()
        await skip(dut, 2)
        pended += len(bench.copies) == copies
        while bench.model.pending:
            await skip(dut, 1)
    await traffic
    await bench.quiet()
    for recorder in recorders:
        recorder.cancel()
    end = cycle_now()
    bench.check_banks("end of traffic")

    # the ports change only at a copy, so each distinct value is taken apart once
    views = {}

    def view(cycle, bank):
        values = max((c for c in changes if c[0] <= cycle), key=lambda c: c[0])[1]
        key = (tuple(values[port] for port in RHO_PORTS), bank)
        if key not in views:
            views[key] = rho_from_ports(values, bank)
        return views[key]

    # each bank holds the set of its latest copy in every clock: the ports hold still between the clocks
    # looked at here
    history = [(0, 0, Settings()), (0, 1, Settings())] + bench.copy_sets
    wants = [rho_fields(s) for _, _, s in history]
    cycles = sorted({c for c, _ in changes} | {c + d for c, _, _ in bench.copy_sets for d in (-1, 0, 1)} | {end})
    faults = []
    for cycle in cycles:
        for bank in (0, 1):
            latest = max((n for n, c in enumerate(history) if c[1] == bank and c[0] <= cycle),
                         key=lambda n: history[n][0])
            wrong = rho_differences(view(cycle, bank), wants[latest])
            if wrong:
                faults.append(f"cycle {cycle} bank {bank}: {wrong}")
    bench.fail.check(not faults, f"{len(faults)} clocks with a bank other than its latest copy: {faults[:3]}")
    stray = [c for c, _ in changes[1:] if c not in bench.copies]
    bench.fail.check(not stray, f"the ports changed outside a copy clock, at {stray[:5]}")

    # every event sees one set, whole, from row 0 to its decision
    mixed = []
    for bank, decision in bench.decided:
        first = decision - DECISION_AFTER_RELEASE
        inside = [first] + [c for c, _ in changes if first < c <= decision]
        sets = {view(c, bank) for c in inside}
        if len(sets) != 1 or not sets <= set(wants):
            mixed.append(decision)
    bench.fail.check(not mixed, f"events that saw more than one pile-up set or none that was copied: decisions at "
                                f"{mixed[:5]}")
    sets_seen = len({view(d, b) for b, d in bench.decided})
    dut._log.info(f"{len(bench.decided)} events saw {sets_seen} pile-up sets, {len(bench.copies)} copies, "
                  f"{len(changes) - 1} port changes, {pended} commits pended, copies {bench.copy_delays} clocks "
                  f"after their bank was free")
    bench.fail.check(len(bench.decided) > 0 and sets_seen > 2, "too few events or sets to compare")
    bench.fail.check(pended > 0, "no commit pended")
    bench.fail.done()
