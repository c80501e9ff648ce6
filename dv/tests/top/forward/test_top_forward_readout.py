import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from forward.forward_bench import Sessions, by_sender, Towers, always_settings, forward_random_towers, require, sent
from vymodel import regs, spy, towers
from vymodel.geometry import N_PHI, N_TOWERS
from vymodel.settings import GLOBAL_BUCKET
from vytb.clock import cycle
from vytb.scenario import LONG, lock_skew, seed, spread_skews
from vytb.top import (EVENT_CLKS, LATENCY_AT_LOCK, ON_TIME_LATE, PHASE_TRAILER, RELEASE_ROW0, LaneFrame, assert_clean,
                      check_run, split_segments)

LEAD_IN = 8


# SPY CAPTURE OF 64 ROWS
async def read_block(tb, first, count):
    await tb.write(regs.SPY_ADDR, first)
    return [await tb.read(regs.SPY_DATA) for _ in range(count)]


async def wait_captured(tb, budget=400):
    for _ in range(budget):
        status = await tb.read(regs.SPY_STATUS)
        if status & 2:
            return status
    raise AssertionError("nothing captured")


@cocotb.test()
async def test_spy_full_capture(dut):
    """A capture of an event with forward occupancy read back whole: rows 0 to 63, the verdict
    words at 4,096 to 4,099, the header at 4,100, zero above and the wrap from 8,191 to 0."""
    runs = Sessions(dut, budget=90000)
    sc = runs.sc
    tb = sc.tb
    rng = np.random.default_rng(seed() * 17 + 1)
    skews = spread_skews(rng)
    errors = {2: "crc", 7: "missing", 33: "crc"}
    await sc.start(always_settings())
    sc.send(16, lambda k, lane: LaneFrame(skew=skews[lane], error=errors.get(lane) if k % 2 else None),
            towers_of=lambda k: forward_random_towers(rng, forward_share=0.9, parity_rate=0.003))
    await sc.run_at(0, 3)
    while len(tb.decisions.seen) < 2:
        await RisingEdge(dut.clk_i)
    armed = await tb.write(regs.SPY_CONTROL, regs.SPY_CONTROL_ARM)
    status = await wait_captured(tb)
    await tb.set_run(0)
    event_word = await tb.read(regs.SPY_EVENT)
    words = dict(enumerate(await read_block(tb, 0, spy.TAG + 3)))
    words[regs.SPY_WORDS - 1], wrapped = await read_block(tb, regs.SPY_WORDS - 1, 2)
    address = await tb.read(regs.SPY_ADDR)
    tb.lanes.cut(cycle())
    await tb.drain(stop=False)
    result = check_run(tb)
    assert_clean(dut, result)

    bcid = (status >> 16) & 0xFFF
    match = [exp for exp in result.expected if exp.bcid == bcid]
    assert match, f"captured crossing ID {bcid} was not decided"
    exp = match[0]
    later = [e for e in result.expected if e.phase0 + RELEASE_ROW0 > armed + 1]
    allowed = {min(later, key=lambda e: e.phase0).bcid} | {
        e.bcid for e in result.expected if abs(e.phase0 + RELEASE_ROW0 - armed) <= 1}
    assert bcid in allowed, f"captured crossing ID {bcid}, expected one of {sorted(allowed)}"
    assert event_word == exp.front.event_num, f"SPY_EVENT {event_word}, model {exp.front.event_num}"
    want = spy.event_image(result.model.lane_frames, exp.phase0, exp.verdicts, exp.bcid, exp.front.event_num)
    bad = [addr for addr, got in words.items() if got != want[addr]]
    for addr in bad[:8]:
        dut._log.error(f"spy word {addr} {spy.describe_addr(addr)} reads {words[addr]:#010x}, "
                       f"model {want[addr]:#010x}")
    assert not bad, f"{len(bad)} of {len(words)} spy words differ"
    assert wrapped == want[0] and address == 1, \
        f"after address 8,191 read {wrapped:#x} (word 0 is {want[0]:#x}) and SPY_ADDR {address}"
    require(any(v != towers.GOOD for v in exp.verdicts), "captured event has no bad lane")
    forward_words = [words[spy.row_addr(r, w)] for r in (0, 1, 2, 3, 60, 61, 62, 63) for w in range(36)]
    require(sum(1 for w in forward_words if w) > 200, "forward rows of the capture nearly empty")
    dut._log.info(f"capture of crossing ID {bcid}, event {event_word}: {len(words)} words match, verdicts "
                  f"{[hex(words[spy.VERDICT_BASE + k]) for k in range(4)]}")


# READOUT COST AT 4,608 TOWERS
COST_BASE = 100
COST_PER_TOWER = 1
COST = COST_BASE + COST_PER_TOWER * N_TOWERS


def depth_limit(base, per_tower, credit):
    return base + per_tower * N_TOWERS - 1 + credit


def full_towers(rng):
    """Every tower above a ZS_THRESHOLD of 3, with jets on top."""
    t = Towers()
    t.et += rng.integers(4, 12, size=t.et.shape)
    for row, phi in ((1, 10), (62, 40), (30, 60)):
        t.blob(row, phi, 600)
    return t.words()


def cost_settings():
    """Items 0 to 7 fire on every event. Bucket i gains the cost minus i per event and has exactly
    the depth the rule needs, so the eligible items show the cost to the byte."""
    s = always_settings()
    s.zs_threshold = 3
    s.cost_base = COST_BASE
    s.cost_per_tower = COST_PER_TOWER
    for i in range(8):
        s.item[i].use_veto = 1
        s.bucket[i].credit = COST - i
        s.bucket[i].depth = depth_limit(COST_BASE, COST_PER_TOWER, COST - i)
    s.bucket[GLOBAL_BUCKET].credit = COST
    s.bucket[GLOBAL_BUCKET].depth = depth_limit(COST_BASE, COST_PER_TOWER, COST)
    return s


async def read_cfg_error(tb):
    await ClockCycles(tb.dut.clk_i, 8)
    return await tb.read(regs.CFG_ERROR_LO) | (await tb.read(regs.CFG_ERROR_HI)) << 32


@cocotb.test()
async def test_readout_cost_and_depth_rule(dut):
    """zs_count reaches 4,608 and sets the cost; CFG_ERROR is set one byte below the depth rule at
    4,608 towers and clear at exactly the limit."""
    runs = Sessions(dut)
    rng = np.random.default_rng(seed() * 29 + 7)
    s = cost_settings()
    result = await runs.run(s, lambda k: full_towers(rng), LEAD_IN + (8 if LONG else 3))
    events = sent(result)
    require(events, "no event decided")
    for exp in events:
        require(exp.front.zs_count == N_TOWERS and exp.result.cost == COST,
                f"zs_count {exp.front.zs_count}, cost {exp.result.cost}")
    require(events[0].result.eligible & 0xFF != 0xFF, "bucket credits do not separate the items")
    dut._log.info(f"eligible items per event: {[hex(e.result.eligible) for e in events]}")

    tb = runs.sc.tb
    got = await read_cfg_error(tb)
    assert got == 0, f"CFG_ERROR {got:#x} with every depth at its limit"
    cases = []
    pairs = ((COST_BASE, COST_PER_TOWER), (0xFFFF, 0xFF), (0, 1), (7, 0))
    for step, (base, per_tower) in enumerate(pairs):
        new = tb.settings.copy()
        new.cost_base, new.cost_per_tower = base, per_tower
        want = 0
        for b, bucket in enumerate(new.bucket):
            short = (b + step) % 3 == 2
            bucket.credit = (b * 2039) % 0x10000
            bucket.depth = depth_limit(base, per_tower, bucket.credit) - short
            want |= int(short) << b
        require(new.cfg_error() == want, f"model CFG_ERROR {new.cfg_error():#x}, limits give {want:#x}")
        await tb.commit(new)
        got = await read_cfg_error(tb)
        cases.append((base, per_tower, got, want))
    dut._log.info(f"CFG_ERROR (base, per tower, read, expected): {[(b, p, hex(g), hex(w)) for b, p, g, w in cases]}")
    for base, per_tower, got, want in cases:
        assert got == want, f"base {base}, {per_tower} per tower: CFG_ERROR {got:#x}, expected {want:#x}"


# LATENCY AND THROUGHPUT
LATE_LANE = 20


def latency_shapes(rng):
    full_forward = Towers()
    for row in (0, 1, 2, 3, 60, 61, 62, 63):
        full_forward.et[row] = 1022
    saturated = Towers(4, rng)
    for row, phi in ((0, 0), (63, 71), (2, 36), (61, 20)):
        saturated.put(row, phi, 1023, sat=True)
    return {10: full_forward.words(), 11: saturated.words(), 12: full_forward.words()}


@cocotb.test()
async def test_latency_and_throughput(dut):
    """Decision at phase 181, 116 clocks after the trailer at the lock, on clean, corrupt, late, saturated
    and full-forward events, one event every 81 clocks, one decision and one record each, none dropped."""
    n = 150 if LONG else 20
    runs = Sessions(dut, budget=6000 + 81 * (n + 30))
    rng = np.random.default_rng(seed() * 37 + 11)
    skews = spread_skews(rng)
    locked = lock_skew(skews)
    late_skew = locked + ON_TIME_LATE + 1
    shapes = latency_shapes(rng)
    broken = {11: {3: "crc"}, 13: {LATE_LANE: "late"}, 14: {9: "crc", LATE_LANE: "late"}}
    if LONG:
        for k in range(20, n, 7):
            broken[k] = {int(rng.integers(0, 36)): "crc", LATE_LANE: "late"}

    def lane_frame(k, lane):
        kind = broken.get(k, {}).get(lane)
        if kind == "late":
            return LaneFrame(skew=late_skew)
        return LaneFrame(skew=skews[lane], error=kind)

    result = await runs.run(always_settings(), lambda k: shapes.get(k, forward_random_towers(rng)), n,
                            lane_frame=lane_frame)
    tb = runs.sc.tb
    events = sent(result)
    latencies = {dec.cycle - (exp.phase0 + PHASE_TRAILER) for dec, exp in zip(tb.decisions.seen, result.expected)}
    dut._log.info(f"latency from the trailer at the lock over {len(result.expected)} events: {sorted(latencies)}")
    assert latencies == {LATENCY_AT_LOCK}, f"latency {latencies}"
    assert len(split_segments(tb.decisions.seen)) == 1, "decisions not one event apart"
    steps = {b.cycle - a.cycle for a, b in zip(tb.decisions.seen, tb.decisions.seen[1:])}
    assert steps == {EVENT_CLKS}, f"decision spacing {steps}"
    assert not any(result.dropped) and len(tb.records) == len(tb.decisions.seen), "record dropped"
    offsets = {exp.phase0 - runs.sc.phase0(k) for k, exp in by_sender(result).items()}
    require(offsets == {locked}, f"phase 0 {sorted(offsets)} clocks after the nominal header")
    indices = set(by_sender(result))
    require({10, 11, 12, 13, 14} <= indices, f"special events decided {sorted(indices & set(range(10, 15)))}")
    flags = [exp.front.quality_flags for exp in events]
    require(any(f & towers.QF_CRC for f in flags) and any(f & towers.QF_LATE for f in flags)
            and any(f & towers.QF_SATURATED for f in flags), "corrupt, late or saturated event missing")
    require(any(exp.verdicts[LATE_LANE] == towers.LATE for exp in events), "lane 7 clocks late not zeroed")
    require(any(exp.front.zs_count >= 8 * N_PHI for exp in events), "no full-forward event")
