import cocotb

import vytb  # noqa: F401
from vymodel import towers
from vytb.clock import cycle
from vytb.scenario import Scenario, menu_settings, physics_towers, spread_skews
from vytb.top import LaneFrame, assert_clean, check_run

N_EVENTS = 11
# Events after the lock search, so that each broken frame reaches a decision
BROKEN = {8: {3: "crc", 4: "missing"}, 9: {10: "short", 27: "marker"}, 10: {15: "notlast"}}


@cocotb.test()
async def test_netlist_events(dut):
    """A few events with lane errors and jet-stream backpressure through the synthesized netlist.

    Only the harness ports are driven and read (packed lanes), so the test
    runs on a netlist whose internal names differ from the RTL. A netlist
    clock costs about half a second on the simulator, so the run is kept
    short and the counters are not read back.
    """
    sc = Scenario(dut, backpressure=0.3, budget=6000)
    await sc.start(menu_settings())
    skews = spread_skews(sc.rng)
    sc.send(N_EVENTS, lambda k, lane: LaneFrame(skew=skews[lane], error=BROKEN.get(k, {}).get(lane)),
            towers_of=lambda k: physics_towers(sc.rng, sat_rate=0.002))
    await sc.run_at(0, 40)

    # The drain waits an event and a decision phase after the RUN clear, and
    # 200 clocks more for the last records of 60 words at 30% backpressure.
    await sc.tb.drain(extra=200)
    result = check_run(sc.tb)
    assert_clean(dut, result)

    decided = len(result.expected)
    flags = [exp.front.quality_flags for exp in result.expected]
    dut._log.info(f"{decided} events decided, quality flags {[hex(f) for f in flags]}, "
                  f"{sum(result.dropped)} records dropped, {len(sc.tb.records)} records, "
                  f"last record at cycle {sc.tb.records[-1][0] if sc.tb.records else None}, "
                  f"end at cycle {cycle()}")
    assert decided >= 3, f"only {decided} events decided"
    assert any(f & towers.QF_LANE_ERROR for f in flags), "no decided event carries a lane error"
    assert len(result.segments) == 1, f"{len(result.segments)} runs of decisions"
