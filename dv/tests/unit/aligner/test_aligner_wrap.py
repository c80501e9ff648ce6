import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import vytb  # noqa: F401  (puts the model on the path)
from aligner.alignbench import EVENT_CLKS, N_LANES, N_ROWS, QUALITY, ROW_CTL
from vymodel import link
from vytb.clock import PERIOD_PS, cycle, start_clock

EVENT_NUM_W = 16
WRAP = 1 << EVENT_NUM_W
ORBIT = 3564
ALL_LANES = (1 << N_LANES) - 1
ROWS_CHECKED_AROUND_WRAP = 6   # events either side of the wrap checked on every row


async def watchdog(clocks):
    """Fail past a clock budget, on one timer rather than a wait per edge."""
    await Timer(clocks * PERIOD_PS, unit="ps")
    raise AssertionError(f"event number wrap did not finish within {clocks} clocks")


async def skip(dut, clocks):
    """Advance to the rising edge clocks ahead with one timer, far cheaper than one wait per edge."""
    await Timer(clocks * PERIOD_PS - PERIOD_PS // 2, unit="ps")
    await RisingEdge(dut.clk_i)


async def sample(dut):
    await ReadOnly()
    ctl = ROW_CTL.unpack(int(dut.row_ctl_o.value))
    quality = QUALITY.unpack(int(dut.quality_o.value))
    return ctl, quality


@cocotb.test()
async def test_event_number_wrap(dut):
    """The 16-bit event number runs through 65,535 and wraps to 0 on the next event. With no lane
    enabled the first period start comes at q = 405, with phase 0 at q = 409 and crossing ID 0, and
    every event is released with every lane disabled. Row 0 of every event is checked, and every
    row of the events near the wrap."""
    total = WRAP + ROWS_CHECKED_AROUND_WRAP + 2
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(EVENT_CLKS * (total + 20)))
    controls = {"run_i": 0, "resync_i": 0, "lane_enable_i": 0, "slot_i": 0, "orbit_i": ORBIT,
                "init_done_i": 1, "active_bank_i": 0}
    for name, value in controls.items():
        getattr(dut, name).value = value
    dut.lane_tvalid_i.value = 0
    dut.lane_tdata_i.value = 0
    dut.lane_tlast_i.value = 0
    dut.rst_ni.value = 0
    await Timer(700, unit="ps")
    await ClockCycles(dut.clk_i, 6)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 3)
    dut.run_i.value = 1
    run_clock = cycle() + 1

    # first row 0: phase 0 of a search with no lane enabled is at q = 409
    first_phase0 = link.START_MIN + link.PERIOD_LEAD
    first = None
    for _ in range(first_phase0 + link.PHASE_RELEASE + 20):
        await RisingEdge(dut.clk_i)
        ctl, quality = await sample(dut)
        if ctl["valid"] and ctl["first"]:
            first = cycle()
            break
    assert first is not None, "no release after RUN with no lane enabled"
    phase0 = first - link.PHASE_RELEASE
    delay = phase0 - first_phase0 - run_clock
    assert 0 <= delay <= 4, f"first phase 0 at {phase0}, {delay} clocks past q = {first_phase0} of a search at RUN"
    dut._log.info(f"first release at clock {first}, search {delay} clocks after RUN")

    errors = []
    near = range(WRAP - ROWS_CHECKED_AROUND_WRAP, WRAP + ROWS_CHECKED_AROUND_WRAP)
    event = 0
    while event < total:
        rows = N_ROWS if event in near else 1
        for row in range(rows):
            if event or row:
                await RisingEdge(dut.clk_i)
                ctl, quality = await sample(dut)
            want_tag = {"bcid": (9 * event) % ORBIT, "event_num": event % WRAP, "bank": 0}
            got = {"valid": ctl["valid"], "first": ctl["first"], "last": ctl["last"], "row": ctl["row"]}
            want = {"valid": 1, "first": int(row == 0), "last": int(row == N_ROWS - 1), "row": row}
            if got != want or ctl["tag"] != want_tag or quality["lanes"] != ALL_LANES:
                errors.append(f"event {event} row {row} at clock {cycle()}: {got} tag {ctl['tag']} lanes "
                              f"{quality['lanes']:#x}, expected {want} tag {want_tag} every lane disabled")
                if len(errors) <= 10:
                    dut._log.error(errors[-1])
        await skip(dut, EVENT_CLKS - rows)
        event += 1
        if event % 8192 == 0:
            dut._log.info(f"{event} events released")
        if len(errors) > 50:
            break
    assert not errors, f"{len(errors)} row mismatches over {event} events"
    dut._log.info(f"{event} events released, event number wrapped from {WRAP - 1} to 0 at event {WRAP}")
