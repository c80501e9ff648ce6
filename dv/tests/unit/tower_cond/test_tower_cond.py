import math
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import vytb  # noqa: F401  (puts the model on the path)
from vymodel import frames, hotmon, towers
from vymodel.settings import Settings
from vytb import svpack
from vytb.svpack import pack_unit_banks
from vytb.clock import start_clock, watchdog
from vytb.rowstream import EVENT_CLKS, RowBench, TableMaster, tag
from backtb import N_ROWS, N_TOWERS, ROW_LAST, FORWARD_ROWS, row_ctl

N_PHI = 72
N_LANES = 36
PKG = svpack.package()
LATENCY = PKG.params["LAT_COND"]
TOWER_ROW = PKG["tower_row_t"]
CTOWER_ROW = PKG["ctower_row_t"]
QUALITY = PKG["quality_t"]
COND_EVENT = PKG["cond_event_t"]
COND_STATS = PKG["cond_stats_t"]
LONG = vytb.long_run()
HOT_FIELDS = ("hot_enable", "hot_threshold", "hot_rise", "hot_fall", "hot_mask_level", "hot_release_level")


def seed_rng():
    return np.random.default_rng(int(os.environ.get("SEED", "1")) * 104729 + 3)


def mask_addr(row, word):
    return 4 * row + word


def hot_addr(row, phi):
    return 128 * row + phi


def hot_settings(bank):
    return {name: getattr(bank, name) for name in HOT_FIELDS}


class CondBench:
    def __init__(self, dut):
        self.dut = dut
        start_clock(dut.clk_i)
        self.bench = RowBench(dut, dut.clk_i, {"row_towers_i": TOWER_ROW},
                              {"row_towers_o": CTOWER_ROW}, LATENCY, dut._log)
        self.bench.hooks.append(self.drive_quality)
        self.bench.observers.append(self.observe)
        self.mask_port = TableMaster(dut.clk_i, dut.mask_req_i, dut.mask_rsp_o)
        self.hot_port = TableMaster(dut.clk_i, dut.hot_req_i, dut.hot_rsp_o)
        self.banks = [Settings.default(), Settings.default()]
        self.manual = np.zeros((N_ROWS, N_PHI), dtype=bool)
        self.hot = hotmon.HotMonitor()
        self.event_num = 0
        self.bcid = 200
        self.next_start = None
        self.quality_at = {}      # cycle -> packed quality to drive from then on
        self.pending_events = []  # expected event_o contents in order
        self.pending_stats = []
        self.event_checks = 0
        self.stats_checks = 0
        self.last_event_tag = None
        self.results = []         # per event: model CondEvent
        dut.hot_clear_i.value = 0
        self.apply_settings()

    def apply_settings(self):
        self.dut.settings_i.value = pack_unit_banks("cond_settings_t", *self.banks)

    def drive_quality(self, cycle):
        if cycle in self.quality_at:
            self.dut.quality_i.value = self.quality_at.pop(cycle)

    def observe(self, cycle):
        if self.bench.in_reset:
            return
        dut = self.dut
        value = dut.event_o.value
        if value.is_resolvable:
            event = COND_EVENT.unpack(int(value))
            if event["valid"] and event["tag"] != self.last_event_tag:
                self.last_event_tag = event["tag"]
                if not self.pending_events:
                    self.bench.error(f"cycle {cycle}: event_o {event} with no event pending")
                else:
                    exp = self.pending_events.pop(0)
                    if event != exp:
                        self.bench.error(f"cycle {cycle}: event_o {event}, expected {exp}")
                    self.event_checks += 1
        else:
            self.bench.error(f"cycle {cycle}: event_o not known")
        value = dut.stats_o.value
        if value.is_resolvable:
            stats = COND_STATS.unpack(int(value))
            if stats["valid"]:
                if not self.pending_stats:
                    self.bench.error(f"cycle {cycle}: stats_o {stats} with no event pending")
                else:
                    exp = self.pending_stats.pop(0)
                    if stats != exp:
                        self.bench.error(f"cycle {cycle}: stats_o {stats}, expected {exp}")
                    self.stats_checks += 1
        else:
            self.bench.error(f"cycle {cycle}: stats_o not known")

    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        self.bench.clear()
        self.pending_events.clear()
        self.pending_stats.clear()
        self.quality_at.clear()
        self.last_event_tag = None
        dut.row_ctl_i.value = 0
        dut.row_towers_i.value = 0
        dut.quality_i.value = 0
        dut.mask_req_i.value = 0
        dut.hot_req_i.value = 0
        dut.hot_clear_i.value = 0
        self.bench.in_reset = True
        await Timer(1, unit="ns")
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1
        self.bench.in_reset = False
        # the manual mask array is zero and the hot memory is cleared after reset
        self.manual[:] = False
        self.hot = hotmon.HotMonitor()
        for _ in range(20000):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.init_done_o.value.is_resolvable and int(dut.init_done_o.value):
                break
        else:
            raise AssertionError("init_done_o not set within 20,000 cycles of reset")
        await RisingEdge(dut.clk_i)

    async def write_manual_mask(self, mask):
        for row in range(N_ROWS):
            for word in range(3):
                bits = 0
                for k in range(32):
                    phi = 32 * word + k
                    if phi < N_PHI and mask[row, phi]:
                        bits |= 1 << k
                await self.mask_port.write(mask_addr(row, word), bits)
        self.manual = mask.copy()

    async def check_manual_mask(self):
        errors = 0
        for row in range(N_ROWS):
            for word in range(3):
                got = await self.mask_port.read(mask_addr(row, word))
                exp = sum(1 << k for k in range(32) if 32 * word + k < N_PHI and self.manual[row, 32 * word + k])
                if got != exp:
                    errors += 1
                    self.bench.error(f"mask row {row} word {word}: read {got:#x}, expected {exp:#x}")
        return errors

    async def check_hot_memory(self, rows):
        for row in rows:
            for phi in range(N_PHI):
                got = await self.hot_port.read(hot_addr(row, phi))
                exp = int(self.hot.count[row, phi]) | (int(self.hot.mask[row, phi]) << 8)
                if got & 0x1FF != exp:
                    self.bench.error(f"hot memory ({row}, {phi}): {got:#x}, expected {exp:#x}")

    def add_event(self, raw, verdicts, bank=0, start=None):
        """raw holds the towers as sent, bad lanes are zeroed here as the aligner does."""
        raw = np.array(raw, dtype=np.int64)
        for lane, verdict in enumerate(verdicts):
            if verdict != towers.GOOD:
                raw[:, 2 * lane:2 * lane + 2] = 0
        settings = self.banks[bank]
        cond = towers.condition_settings(raw, verdicts, self.manual, self.hot.mask_for_event(), settings)
        masks_set, masks_released = self.hot.update(raw, verdicts, hot_settings(settings))
        if start is None:
            start = self.next_start if self.next_start is not None else self.bench.cycle + 4
        assert start > self.bench.cycle + 1, f"event scheduled at cycle {start}, now {self.bench.cycle}"
        event_tag = tag(self.bcid, self.event_num & 0xFFFF, bank)
        flags, lanes = towers.link_quality(verdicts)
        self.quality_at[start - 1] = QUALITY.pack({"flags": flags, "lanes": lanes})
        for row in range(N_ROWS):
            words = [int(w) for w in raw[row]]
            exp = [(int(cond.et[row, p]), int(cond.sat[row, p]), int(cond.em[row, p])) for p in range(N_PHI)]
            self.bench.add_row(start + row, row_ctl(row, event_tag), {"row_towers_i": TOWER_ROW.pack(words)},
                               exp, self.compare)
        self.pending_events.append({"valid": 1, "tag": event_tag,
                                    "quality": {"flags": cond.quality_flags, "lanes": cond.quality_lanes},
                                    "zs_count": cond.zs_count})
        self.pending_stats.append({"valid": 1, "parity_errors": cond.parity_errors, "saturated": cond.saturated,
                                   "masks_set": masks_set, "masks_released": masks_released})
        self.results.append(cond)
        self.event_num += 1
        self.bcid = (self.bcid + 9) % 3564
        self.next_start = start + EVENT_CLKS
        return start

    @staticmethod
    def compare(ctl, outputs, expected):
        errors = []
        for phi, (got, exp) in enumerate(zip(outputs["row_towers_o"], expected)):
            if (got["et"], got["sat"], got["em"]) != exp:
                errors.append(f"phi {phi}: et {got['et']} sat {got['sat']} em {got['em']}, expected {exp}")
        return errors

    async def drain(self, extra=20):
        last = max(self.bench.expected) if self.bench.expected else self.bench.cycle
        while self.bench.cycle <= last + extra:
            await RisingEdge(self.dut.clk_i)

    async def wait_until(self, cycle):
        while self.bench.cycle < cycle:
            await RisingEdge(self.dut.clk_i)

    def finish(self):
        self.bench.running = False
        log = self.dut._log
        log.info(f"{self.bench.rows_checked} rows, {self.event_checks} event results and "
                 f"{self.stats_checks} statistics checked")
        assert not self.pending_events, f"{len(self.pending_events)} events without event_o"
        assert not self.pending_stats, f"{len(self.pending_stats)} events without stats_o"
        assert self.bench.errors == 0, f"{self.bench.errors} mismatches"


async def start_bench(dut, budget=400000):
    cb = CondBench(dut)
    cocotb.start_soon(watchdog(dut.clk_i, budget, "tower conditioner test"))
    cocotb.start_soon(cb.bench.run())
    await cb.reset()
    return cb


def random_verdicts(rng, bad_rate):
    verdicts = [towers.GOOD] * N_LANES
    for lane in range(N_LANES):
        if rng.random() < bad_rate:
            verdicts[lane] = int(rng.integers(1, 7))
    return verdicts


def quiet_event():
    return np.zeros((N_ROWS, N_PHI), dtype=np.int64)


@cocotb.test()
async def test_random(dut):
    """Random towers, verdicts, parity errors, saturation, masks, scales and hot counts."""
    rng = seed_rng()
    cb = await start_bench(dut, budget=3000000)
    for bank in cb.banks:
        bank.eta_scale = [int(x) for x in rng.integers(0, 1024, size=N_ROWS)]
        bank.eta_scale[0] = 256
        bank.zs_threshold = int(rng.integers(0, 300))
        bank.hot_enable = 1
        bank.hot_threshold = int(rng.integers(600, 1000))
        bank.hot_rise = int(rng.integers(16, 100))
        bank.hot_fall = int(rng.integers(1, 40))
        bank.hot_mask_level = int(rng.integers(100, 256))
        bank.hot_release_level = int(rng.integers(0, bank.hot_mask_level))
        bank.eg_had_frac_max = int(rng.integers(0, 8))
        bank.eg_fg_veto = int(rng.integers(0, 2))
    cb.apply_settings()
    await cb.write_manual_mask(rng.random((N_ROWS, N_PHI)) < 0.05)
    n_events = 120 if LONG else 10
    hot_spots = rng.integers(0, N_ROWS * N_PHI, size=40)
    for i in range(n_events):
        raw = frames.random_towers(rng, occupancy=float(rng.choice([0.1, 1.0])),
                                   sat_rate=0.005, parity_rate=0.003, et_1023_rate=0.003)
        raw = raw.astype(np.int64)
        for spot in hot_spots[: 20 + (i % 20)]:
            raw[spot // N_PHI, spot % N_PHI] = frames.make_tower(int(rng.integers(900, 1024)))
        cb.add_event(raw, random_verdicts(rng, 0.1), bank=int(rng.integers(0, 2)))
    await cb.drain()
    await cb.check_hot_memory(list(range(0, N_ROWS, 11)) + [ROW_LAST])
    await cb.check_manual_mask()
    cb.finish()


@cocotb.test()
async def test_hot_window_with_corrupt_lane(dut):
    """A tower firing in every event is masked within the window plus two, a CRC event inside (DR9)."""
    cb = await start_bench(dut)
    for bank in cb.banks:
        bank.hot_enable = 1
        bank.hot_rise = 32
        bank.hot_mask_level = 128
        bank.hot_release_level = 64
        bank.hot_fall = 16
    cb.apply_settings()
    row, phi = 17, 9
    lane = phi // 2
    window = math.ceil(128 / 32)
    masked_event = None
    for event in range(window + 6):
        raw = quiet_event()
        raw[row, phi] = frames.make_tower(1000)
        verdicts = [towers.GOOD] * N_LANES
        if event == 2:
            verdicts[lane] = towers.CRC
        cb.add_event(raw, verdicts)
        if masked_event is None and cb.results[-1].et[row, phi] == 0 and verdicts[lane] == towers.GOOD:
            masked_event = event
    dut._log.info(f"model masks the tower from event {masked_event}, window {window}")
    assert masked_event is not None and masked_event + 1 <= window + 2, "model breaks the hot-tower bound"
    # quiet until released
    for _ in range(16):
        cb.add_event(quiet_event(), [towers.GOOD] * N_LANES)
    assert not cb.hot.mask[row, phi], "model did not release the quiet tower"
    await cb.drain()
    await cb.check_hot_memory([row])
    cb.finish()


@cocotb.test()
async def test_stuck_saturation(dut):
    """A stuck saturation bit with ET 0 fires and is auto-masked, then the event flag shows it."""
    cb = await start_bench(dut)
    for bank in cb.banks:
        bank.hot_enable = 1
        bank.hot_rise = 64
        bank.hot_mask_level = 200
    cb.apply_settings()
    for _ in range(7):
        raw = quiet_event()
        raw[40, 70] = frames.make_tower(0, sat=True)
        raw[3, 3] = frames.make_tower(5, bad_parity=True)
        cb.add_event(raw, [towers.GOOD] * N_LANES)
    assert cb.results[0].et[40, 70] == 1023 and cb.results[-1].et[40, 70] == 0
    await cb.drain()
    cb.finish()


@cocotb.test()
async def test_hot_disable_and_clear(dut):
    """HOT_ENABLE clear holds counts and unmasks, a clear request zeroes the memory."""
    cb = await start_bench(dut)
    for bank in cb.banks:
        bank.hot_enable = 1
        bank.hot_rise = 128
        bank.hot_mask_level = 128
    cb.banks[1].hot_enable = 0
    cb.apply_settings()
    raw = quiet_event()
    raw[5, 50] = frames.make_tower(1010)
    for bank in (0, 0, 1, 1, 0):
        cb.add_event(raw, [towers.GOOD] * N_LANES, bank=bank)
    await cb.drain()
    await cb.check_hot_memory([5])
    # the clear pulse falls between events, so the next event writes zeros
    await RisingEdge(dut.clk_i)
    dut.hot_clear_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.hot_clear_i.value = 0
    cb.hot.request_clear()
    cb.next_start = cb.bench.cycle + 10
    for bank in (0, 0):
        cb.add_event(raw, [towers.GOOD] * N_LANES, bank=bank)
    await cb.drain()
    await cb.check_hot_memory([5])
    cb.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of an event, then clean events and a table access right after init."""
    rng = seed_rng()
    cb = await start_bench(dut)
    for _ in range(2):
        cb.add_event(frames.random_towers(rng).astype(np.int64), [towers.GOOD] * N_LANES)
    await cb.wait_until(cb.next_start - EVENT_CLKS + 30)
    await cb.reset(cycles=2)
    await cb.write_manual_mask(rng.random((N_ROWS, N_PHI)) < 0.02)
    cb.next_start = cb.bench.cycle + 3
    for _ in range(3):
        cb.add_event(frames.random_towers(rng, parity_rate=0.01).astype(np.int64), random_verdicts(rng, 0.1))
    await cb.drain()
    cb.finish()


def em_event(rng, sat_rows=(), zero_rows=()):
    """Every fraction code and fine-grain value on every row, ET 0 to 1,023, saturation on some rows."""
    raw = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    for row in range(N_ROWS):
        for phi in range(N_PHI):
            had_frac = (phi + row) % 8
            fine_grain = (phi // 8 + row) % 2
            et = 0 if row in zero_rows else int(rng.choice([0, 1, int(rng.integers(2, 1023)), 1022, 1023]))
            raw[row, phi] = frames.make_tower(et, had_frac, fine_grain, sat=row in sat_rows and phi % 3 == 0)
    return raw


@cocotb.test()
async def test_em_bit(dut):
    """em at, above and below EG_HAD_FRAC_MAX, fine grain with the veto on and off, clear on every zeroed tower."""
    rng = seed_rng()
    cb = await start_bench(dut, budget=1000000)
    for bank in cb.banks:
        bank.eta_scale[9] = 0
        bank.eta_scale[10] = 1023
    cb.apply_settings()
    # every limit with the veto off and on, in both banks
    for limit in range(8):
        for veto in (0, 1):
            bank = (limit + veto) % 2
            cb.banks[bank].eg_had_frac_max = limit
            cb.banks[bank].eg_fg_veto = veto
            cb.apply_settings()
            cb.add_event(em_event(rng, sat_rows=(3, 40), zero_rows=(7,)), [towers.GOOD] * N_LANES, bank=bank)
            await cb.drain(extra=4)
    # zeroed towers whose raw words would give em: every bad verdict, parity errors, manual mask
    for bank in cb.banks:
        bank.eg_had_frac_max = 7
        bank.eg_fg_veto = 0
    cb.apply_settings()
    mask = np.zeros((N_ROWS, N_PHI), dtype=bool)
    mask[20, :] = True
    mask[:, 33] = True
    await cb.write_manual_mask(mask)
    cb.next_start = cb.bench.cycle + 4
    verdicts = [towers.GOOD] * N_LANES
    for lane, verdict in zip(range(29, 36), range(1, 7)):
        verdicts[lane] = verdict
    raw = em_event(rng, sat_rows=(5, 20))
    for phi in range(0, N_PHI, 5):
        raw[30, phi] = frames.make_tower(int(rng.integers(0, 1024)), 0, 0, sat=phi % 10 == 0, bad_parity=True)
    raw[31, :] = [frames.make_tower(1023, 0, 0, bad_parity=True)] * N_PHI
    cb.add_event(raw, verdicts)
    await cb.drain(extra=4)
    zeroed = cb.results[-1]
    assert not zeroed.em[30, ::5].any() and not zeroed.em[31].any() and not zeroed.em[20].any()
    assert not zeroed.em[:, 2 * 29:2 * 35].any() and zeroed.em[:, 2 * 35:].any()
    await cb.write_manual_mask(np.zeros((N_ROWS, N_PHI), dtype=bool))
    cb.next_start = cb.bench.cycle + 4
    # auto-masked towers: one firing event sets the mask bit, the next event is conditioned with it
    for bank in cb.banks:
        bank.hot_enable = 1
        bank.hot_threshold = 900
        bank.hot_rise = 255
        bank.hot_fall = 255
        bank.hot_mask_level = 1
        bank.hot_release_level = 0
    cb.apply_settings()
    hot = em_event(rng)
    hot[44, :] = [frames.make_tower(1000, 0, 0) for _ in range(N_PHI)]
    hot[45, 10] = frames.make_tower(5, 0, 0, sat=True)
    first_hot = len(cb.results)
    for _ in range(3):
        cb.add_event(hot, [towers.GOOD] * N_LANES)
    await cb.drain(extra=4)
    assert cb.results[first_hot].em[44].all() and cb.results[first_hot].em[45, 10]
    assert not cb.results[-1].em[44].any() and not cb.results[-1].em[45, 10]
    # hot monitor off: the auto-mask bits are ignored and em follows the rule again
    for bank in cb.banks:
        bank.hot_enable = 0
    cb.apply_settings()
    cb.add_event(hot, [towers.GOOD] * N_LANES)
    await cb.drain()
    assert cb.results[-1].em[44].all()
    cb.finish()


def mask_word_bits(mask, row, word):
    return sum(1 << k for k in range(32) if 32 * word + k < N_PHI and mask[row, 32 * word + k])


@cocotb.test()
async def test_mask_write_between_rows(dut):
    """Mask words of an early and a late row written while the rows of an event enter, between
    the two: the early row keeps the old bits, the late row takes the new ones, and each write
    is acknowledged without waiting for the rows to pass."""
    rng = seed_rng()
    cb = await start_bench(dut, budget=1000000)
    early, late = 10, 40
    for trial in range(24 if LONG else 6):
        old = cb.manual.copy()
        new = old.copy()
        phis = [int(p) for p in rng.integers(0, N_PHI, size=2)]
        new[early, phis[0]] = not old[early, phis[0]]
        new[late, phis[1]] = not old[late, phis[1]]
        raw = quiet_event()
        raw[early, phis[0]] = frames.make_tower(int(rng.integers(300, 900)))
        raw[late, phis[1]] = frames.make_tower(int(rng.integers(300, 900)))
        seen = old.copy()
        seen[late:] = new[late:]
        cb.manual = seen
        start = cb.add_event(raw, [towers.GOOD] * N_LANES)
        cb.manual = new
        raise_row = early + 2 + trial % 16
        await cb.wait_until(start + raise_row)
        for row, phi in ((early, phis[0]), (late, phis[1]))[::1 if trial % 2 else -1]:
            word = phi // 32
            await cb.mask_port.write(mask_addr(row, word), mask_word_bits(new, row, word))
        done = cb.bench.cycle
        assert done < start + late - 1, (f"mask writes of trial {trial} acknowledged at cycle {done}, "
                                         f"row {late} entered at cycle {start + late}")
        dut._log.info(f"trial {trial}: writes raised at row {raise_row}, done at row {done - start}")
        await cb.drain(extra=4)
        cb.next_start = cb.bench.cycle + 4
    await cb.check_manual_mask()
    cb.finish()


# FORWARD ROWS
@cocotb.test()
async def test_forward_rows(dut):
    """Forward rows under every rule: hot towers auto-masked, the manual mask over the whole
    array (rows 0 and 63, both halves and the rows at the split), parity errors, saturation and a zeroed
    lane, with the mask array and the hot memory of the forward rows read back."""
    rng = seed_rng()
    cb = await start_bench(dut, budget=2000000)
    for bank in cb.banks:
        bank.hot_enable = 1
        bank.hot_threshold = 900
        bank.hot_rise = 64
        bank.hot_fall = 16
        bank.hot_mask_level = 128
        bank.hot_release_level = 32
        bank.zs_threshold = int(rng.integers(0, 50))
    cb.banks[1].eta_scale = [int(x) for x in rng.integers(0, 1024, size=N_ROWS)]
    cb.apply_settings()
    half = N_ROWS // 2
    mask = np.zeros((N_ROWS, N_PHI), dtype=bool)
    mask[0, ::7] = True
    mask[ROW_LAST, 3::5] = True
    mask[half - 1, N_PHI - 1] = True
    mask[half, 0] = True
    mask[FORWARD_ROWS, 31] = True
    mask[FORWARD_ROWS, 32] = True
    mask |= rng.random((N_ROWS, N_PHI)) < 0.01
    hot_spots = [(0, 2), (1, N_PHI - 1), (3, 35), (60, 10), (62, 41), (ROW_LAST, N_PHI - 1), (ROW_LAST, 2)]
    for spot in hot_spots:
        mask[spot] = False
    await cb.write_manual_mask(mask)
    await cb.check_manual_mask()
    lane = N_LANES - 1
    n_events = 30 if LONG else 12
    for event in range(n_events):
        raw = frames.random_towers(rng, occupancy=0.3, sat_rate=0.01, parity_rate=0.01).astype(np.int64)
        if event < n_events - 6:
            for row, phi in hot_spots:
                raw[row, phi] = frames.make_tower(int(rng.integers(950, 1024)))
        raw[2, 5] = frames.make_tower(100, bad_parity=True)
        raw[61, 6] = frames.make_tower(0, sat=True)
        raw[ROW_LAST, 40] = frames.make_tower(1023)
        raw[0, 70] = frames.make_tower(700)
        verdicts = [towers.GOOD] * N_LANES
        if event % 4 == 3:
            verdicts[lane] = towers.CRC
        cb.add_event(raw, verdicts, bank=event % 2)
    await cb.drain()
    await cb.check_hot_memory(FORWARD_ROWS)
    await cb.check_manual_mask()
    masked = [spot for spot in hot_spots if any(result.et[spot] == 0 for result in cb.results[2:-6])]
    assert len(masked) == len(hot_spots), f"test: the model auto-masks only {masked}"
    cb.finish()


@cocotb.test()
async def test_zs_count_every_tower(dut):
    """The zero-suppressed count reaches every tower of the event, and drops by one lane's towers
    when that lane is zeroed."""
    cb = await start_bench(dut)
    for bank in cb.banks:
        bank.zs_threshold = 0
    cb.banks[1].zs_threshold = 999
    cb.apply_settings()
    raw = np.full((N_ROWS, N_PHI), frames.make_tower(1000), dtype=np.int64)
    cb.add_event(raw, [towers.GOOD] * N_LANES, bank=0)
    cb.add_event(raw, [towers.GOOD] * N_LANES, bank=1)
    zeroed = [towers.GOOD] * N_LANES
    zeroed[0] = towers.LATE
    cb.add_event(raw, zeroed, bank=0)
    await cb.drain()
    counts = [result.zs_count for result in cb.results]
    assert counts[:2] == [N_TOWERS, N_TOWERS] and counts[2] == N_TOWERS - 2 * N_ROWS, f"test: model counts {counts}"
    cb.finish()
