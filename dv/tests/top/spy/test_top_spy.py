import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import vytb  # noqa: F401
from vymodel import spy
from vytb.scenario import LONG, Scenario, menu_settings, physics_towers, spread_skews
from vytb.top import EVENT_CLKS, N_ROWS, RELEASE_ROW0, LaneFrame, assert_clean, check_run

SPY_CONTROL = 0x0034
SPY_BCID = 0x0038
SPY_STATUS = 0x003C
SPY_EVENT = 0x0040
SPY_ADDR = 0x0044
SPY_DATA = 0x0048
ARMED = 1
CAPTURED = 2


async def read_block(tb, first, count):
    await tb.write(SPY_ADDR, first)
    return [await tb.read(SPY_DATA) for _ in range(count)]


async def read_capture(tb, full):
    """Every word up to the tag, or rows 0, 1, 31, 62 and 63 with the verdicts and the tag."""
    if full:
        words = await read_block(tb, 0, spy.TAG + 1)
        return dict(enumerate(words))
    out = {}
    for row in (0, 1, 31, N_ROWS - 2, N_ROWS - 1):
        first = spy.row_addr(row, 0)
        out.update(zip(range(first, first + spy.ROW_STRIDE), await read_block(tb, first, spy.ROW_STRIDE)))
    out.update(zip(range(spy.VERDICT_BASE, spy.TAG + 1), await read_block(tb, spy.VERDICT_BASE, spy.TAG + 1 - spy.VERDICT_BASE)))
    return out


async def wait_captured(tb, budget=400):
    for _ in range(budget):
        status = await tb.read(SPY_STATUS)
        if status & CAPTURED:
            return status
    raise AssertionError("nothing captured")


def compare_capture(dut, result, capture, what, allowed_bcids=None):
    status, event_word, words = capture
    bcid = (status >> 16) & 0xFFF
    match = [exp for exp in result.expected if exp.bcid == bcid]
    assert match, f"{what}: captured crossing ID {bcid} was not decided"
    exp = match[0]
    if allowed_bcids is not None:
        assert bcid in allowed_bcids, f"{what}: captured crossing ID {bcid}, expected one of {sorted(allowed_bcids)}"
    assert event_word == exp.front.event_num, f"{what}: SPY_EVENT {event_word}, model {exp.front.event_num}"
    want = spy.event_image(result.model.lane_frames, exp.phase0, exp.verdicts, exp.bcid, exp.front.event_num)
    bad = [addr for addr, got in words.items() if got != want[addr]]
    for addr in bad[:8]:
        dut._log.error(f"{what}: word {addr} reads {words[addr]:#010x}, model {want[addr]:#010x}")
    assert not bad, f"{what}: {len(bad)} of {len(words)} spy words differ"
    dut._log.info(f"{what}: crossing ID {bcid}, event {event_word}, {len(words)} words match")


def next_after(result, armed):
    """Crossing IDs the capture after an ARM completed at clock armed may have."""
    later = [e for e in result.expected if e.phase0 + RELEASE_ROW0 > armed + 1]
    first = min(later, key=lambda e: e.phase0)
    return {first.bcid} | {e.bcid for e in result.expected if abs(e.phase0 + RELEASE_ROW0 - armed) <= 1}


@cocotb.test()
async def test_spy_next_and_chosen_event(dut):
    """ARM under traffic captures the next event, ARM with MODE a chosen crossing ID. The first
    capture is read whole, with bad lanes zeroed and the verdicts and tag of the model."""
    sc = Scenario(dut, backpressure=0.0, budget=66000)
    await sc.start(menu_settings())
    tb = sc.tb
    skews = spread_skews(sc.rng)
    errors = {2: "crc", 7: "missing", 30: "short"}
    sc.send(420, lambda k, lane: LaneFrame(skew=skews[lane], error=errors.get(lane) if k % 2 else None),
            towers_of=lambda k: physics_towers(sc.rng, parity_rate=0.005))
    await sc.run_at(0, 3)
    while len(tb.decisions.seen) < 2:
        await RisingEdge(dut.clk_i)
    armed = await tb.write(SPY_CONTROL, 1)
    status = await wait_captured(tb)
    # stop the run so that the long read does not outlast the stimulus
    await tb.set_run(0)
    first = (status, await tb.read(SPY_EVENT), await read_capture(tb, full=True))
    await tb.set_run(1)
    while tb.decisions.seen[-1].cycle < tb.run_log[-1][0] + 400:
        await RisingEdge(dut.clk_i)
    target = (tb.decisions.seen[-1].bcid + 9 * 4) % 3564
    await tb.write(SPY_BCID, target)
    await tb.write(SPY_CONTROL, 3)
    status = await wait_captured(tb)
    second = (status, await tb.read(SPY_EVENT), await read_capture(tb, full=LONG))
    now = sc.tb.decisions.seen[-1].cycle
    tb.lanes.cut(sc.phase0((now - sc.base) // EVENT_CLKS + 2) + 75)
    await tb.drain()
    result = check_run(tb, search_starts=[c for c, v in tb.run_log if v])
    assert_clean(dut, result)
    compare_capture(dut, result, first, "ARM", next_after(result, armed))
    compare_capture(dut, result, second, "ARM with MODE", {target})


@cocotb.test()
async def test_spy_rearm_while_reading(dut):
    """A new ARM in the middle of reading a capture: after the new capture every word is the new event's."""
    sc = Scenario(dut, backpressure=0.0, budget=30000)
    await sc.start(menu_settings())
    tb = sc.tb
    skews = spread_skews(sc.rng)
    sc.send(70, lambda k, lane: LaneFrame(skew=skews[lane], error="crc" if lane == 11 and k % 3 == 0 else None))
    await sc.run_at(0, 50)
    while len(tb.decisions.seen) < 1:
        await RisingEdge(dut.clk_i)
    await tb.write(SPY_CONTROL, 1)
    await wait_captured(tb)
    await read_block(tb, spy.row_addr(10, 0), 40)
    armed = await tb.write(SPY_CONTROL, 1)
    status = await tb.read(SPY_STATUS)
    assert not status & CAPTURED, "CAPTURED still set after ARM"
    await read_block(tb, spy.row_addr(11, 0), 20)
    status = await wait_captured(tb)
    capture = (status, await tb.read(SPY_EVENT), await read_capture(tb, full=False))
    await tb.drain()
    result = check_run(tb)
    assert_clean(dut, result)
    compare_capture(dut, result, capture, "re-ARM", next_after(result, armed))


@cocotb.test()
async def test_spy_read_after_reset(dut):
    """An SPY_DATA read in the first clock after reset completes, status and event read zero."""
    sc = Scenario(dut, backpressure=0.0, budget=20000)
    await sc.start(menu_settings())
    tb = sc.tb
    skews = spread_skews(sc.rng)
    sc.send(20, lambda k, lane: LaneFrame(skew=skews[lane]))
    await sc.run_at(0, 20)
    while len(tb.decisions.seen) < 1:
        await RisingEdge(dut.clk_i)
    await tb.write(SPY_CONTROL, 1)
    await wait_captured(tb)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    tb.clear(keep_stimulus=True)
    dut.rst_ni.value = 1
    await tb.read(SPY_DATA)
    status = await tb.read(SPY_STATUS)
    event = await tb.read(SPY_EVENT)
    assert status == 0 and event == 0, f"SPY_STATUS {status:#x} and SPY_EVENT {event:#x} after reset"
    address = await tb.read(SPY_ADDR)
    assert address == 1, f"SPY_ADDR {address} after one SPY_DATA read from reset"
