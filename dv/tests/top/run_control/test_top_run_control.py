import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import vytb  # noqa: F401
from vymodel import frames, regs, towers
from vytb.clock import cycle
from vytb.scenario import LONG, Scenario, menu_settings, physics_towers, spread_skews
from vytb.top import (EVENT_CLKS, N_ROWS, PHASE_DECISION, RELEASE_LAST, RELEASE_ROW0, LaneFrame, assert_clean,
                      check_counters, check_run, last_started, split_segments, write_at)

RESYNC_ROWS = list(range(0, N_ROWS, 3)) if LONG else [0, 3, 14, 27, N_ROWS - 1]
RUN_CLEAR_ROWS = list(range(1, N_ROWS, 4)) if LONG else [1, 20, 50]


async def wait_decision(tb, after_cycle, budget=3000):
    for _ in range(budget):
        if tb.decisions.seen and tb.decisions.seen[-1].cycle > after_cycle:
            return tb.decisions.seen[-1]
        await RisingEdge(tb.dut.clk_i)
    raise AssertionError(f"no decision within {budget} clocks of cycle {after_cycle}")


async def wait_new_run(tb, budget=3000):
    """First decision of a run that starts after the decisions seen so far."""
    seen = len(tb.decisions.seen)
    for _ in range(budget):
        for dec in tb.decisions.seen[seen:]:
            before = tb.decisions.seen[tb.decisions.seen.index(dec) - 1] if tb.decisions.seen.index(dec) else None
            if before is None or dec.cycle - before.cycle != EVENT_CLKS:
                return dec
        await RisingEdge(tb.dut.clk_i)
    raise AssertionError(f"no new run of decisions within {budget} clocks")


@cocotb.test()
async def test_resync_at_release_rows(dut):
    """RESYNC at release rows of an event: every started event decided once, then a new lock (DR2)."""
    sc = Scenario(dut, budget=1500 * len(RESYNC_ROWS) + 6000)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    n_events = 24 + 13 * len(RESYNC_ROWS)
    sc.send(n_events, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb = sc.tb
    await sc.run_at(0, 10)
    stops = []
    for row in RESYNC_ROWS:
        dec = await wait_new_run(tb)
        p0 = dec.cycle - PHASE_DECISION
        target = p0 + 2 * EVENT_CLKS + RELEASE_ROW0 + row
        done = await write_at(tb, regs.RESYNC, 1, target)
        stops.append((row, done, last_started(p0, done)))
        dut._log.info(f"RESYNC at release row {row} of the event with phase 0 at {p0 + 2 * EVENT_CLKS}, "
                      f"done at cycle {done}")
    # a second RESYNC during the search that follows restarts it
    await wait_new_run(tb)
    last_seg_start = tb.decisions.seen[-1].cycle
    dec = tb.decisions.seen[-1]
    done = await write_at(tb, regs.RESYNC, 1, dec.cycle + 30)
    await ClockCycles(dut.clk_i, PHASE_DECISION + 140)
    restart = await tb.write(regs.RESYNC, 1)
    dut._log.info(f"RESYNC at {done}, then again at {restart} during the search")
    await tb.drain()
    segments = split_segments(tb.decisions.seen)
    starts = [tb.run_log[0][0]] + [seg[-1].cycle - PHASE_DECISION + RELEASE_LAST for seg in segments[:-1]]
    starts[-1] = restart
    result = check_run(tb, search_starts=starts)
    assert_clean(dut, result)
    assert len(segments) == len(RESYNC_ROWS) + 2, f"{len(segments)} runs of decisions for {len(RESYNC_ROWS) + 1} resyncs"
    for seg, (row, done, last_p0) in zip(segments, stops):
        got = seg[-1].cycle - PHASE_DECISION
        assert got in last_p0, (f"RESYNC at row {row} (done {done}): last event decided has phase 0 at {got}, "
                                f"expected {sorted(last_p0)}")


@cocotb.test()
async def test_run_clear_at_release_rows(dut):
    """RUN clear at release rows: started events finish, nothing more is decided until RUN is set (DR2)."""
    sc = Scenario(dut, budget=2000 * len(RUN_CLEAR_ROWS) + 6000)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    n_events = 12 + 16 * len(RUN_CLEAR_ROWS)
    sc.send(n_events, lambda k, lane: LaneFrame(skew=skews[lane]))
    tb = sc.tb
    await sc.run_at(0, 10)
    stops = []
    starts = [tb.run_log[-1][0]]
    for row in RUN_CLEAR_ROWS:
        dec = await wait_decision(tb, cycle())
        p0 = dec.cycle - PHASE_DECISION
        target = p0 + 2 * EVENT_CLKS + RELEASE_ROW0 + row
        await tb.wait_cycle(target - 6)
        done = await tb.set_run(0)
        stops.append((row, done, last_started(p0, done)))
        await ClockCycles(dut.clk_i, 4 * EVENT_CLKS)
        assert tb.decisions.seen[-1].cycle - PHASE_DECISION in stops[-1][2], "decisions after RUN clear"
        starts.append(await tb.set_run(1))
    await tb.drain()
    result = check_run(tb, search_starts=starts)
    assert_clean(dut, result)
    for seg, (row, done, last_p0) in zip(result.segments, stops):
        got = seg[-1].cycle - PHASE_DECISION
        assert got in last_p0, (f"RUN clear at row {row} (done {done}): last event decided has phase 0 at "
                                f"{got}, expected {sorted(last_p0)}")


LUT_ROW = 27


def lut_row_towers(rng, k):
    """Physics towers with one isolated seed in LUT_ROW, so that every event has a jet calibrated
    by the LUT bin that the test writes."""
    raw = physics_towers(rng)
    phi = 8 + 11 * (k % 5)
    area = (slice(LUT_ROW - 4, LUT_ROW + 5), slice(phi - 4, phi + 5))
    raw[area] = frames.fix_parity(raw[area] & (0xFFFF ^ frames.ET_MASK ^ frames.PARITY_BIT))
    raw[LUT_ROW, phi] = frames.fix_parity(np.array([300 + 40 * (k % 16)]))[0]
    return raw


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of an event, an APB read and a lane word in the first clock after it,
    then a new run that matches the model."""
    sc = Scenario(dut, budget=12000)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(30, lambda k, lane: LaneFrame(skew=skews[lane]), towers_of=lambda k: lut_row_towers(sc.rng, k))
    tb = sc.tb
    await sc.run_at(0, 10)
    dec = await wait_decision(tb, cycle())
    await tb.wait_cycle(dec.cycle + 40)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    lost = len(tb.decisions.seen)
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    tb.clear(keep_stimulus=True)
    dut.rst_ni.value = 1
    # a LUT write in the first clock after reset waits for INIT_DONE and must survive the
    # initialization sweep (DR5)
    settings = menu_settings()
    eta_bin = settings.calib_bin[LUT_ROW]
    lut = {0: (1500, -3)}
    await tb.write(0x4000 + 256 * eta_bin, lut[0][0])
    ident = await tb.read(regs.ID)
    assert ident == regs.ID_VALUE, f"ID read {ident:#x} right after reset"
    dut._log.info(f"{lost} decisions before the reset, LUT write and ID read right after it")
    await tb.write(0x4000 + 256 * eta_bin + 4, lut[0][1] & 0xFFFF)
    for et_bin in range(1, 32):
        lut[et_bin] = (2048 - 20 * et_bin, (et_bin * 37) % 200 - 100)
        await tb.write(0x4000 + 256 * eta_bin + 8 * et_bin, lut[et_bin][0])
        await tb.write(0x4000 + 256 * eta_bin + 8 * et_bin + 4, lut[et_bin][1] & 0xFFFF)
    for et_bin in (0, 13, 31):
        got = await tb.read(0x4000 + 256 * eta_bin + 8 * et_bin)
        assert got == lut[et_bin][0], f"LUT multiplier {et_bin} reads {got}"
    await tb.wait_init()
    await tb.configure(settings, slot=5)
    await tb.set_run(1)
    await tb.drain()

    def with_lut(model):
        for et_bin, (mult, offset) in lut.items():
            model.backend.lut.set(eta_bin, et_bin, mult, offset)
    result = check_run(tb, prepare_model=with_lut)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    rows = {j.row for exp in result.expected for j in exp.front.candidates}
    dut._log.info(f"candidates in rows {sorted(rows)}")
    # stimulus check: the LUT writes after the reset must leave events with frames and with jets
    # in the rows of the written bin, or the run would not test the LUT
    last_sent = sc.phase0(sc.n_sent - 1) + EVENT_CLKS // 2
    unsent = [exp.phase0 for exp in result.expected
              if exp.phase0 <= last_sent and any(v != towers.GOOD for v in exp.verdicts)]
    assert not unsent, f"events after the reset without good frames on every lane: phase 0 at {unsent[:6]}"
    lut_jets = [(exp.phase0, j.row, j.phi) for exp in result.expected for j in exp.front.candidates
                if settings.calib_bin[j.row] == eta_bin]
    assert lut_jets, f"no jet candidate after the reset in the rows of calibration bin {eta_bin}"
    dut._log.info(f"{len(result.expected)} events after the reset, {len(lut_jets)} candidates calibrated with "
                  f"the written LUT bin")
