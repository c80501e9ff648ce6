import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from forward.forward_bench import Sessions, Towers, require, sent
from topo.topo_bench import (CODE_SATURATED, FORWARD_ROWS, JET_MHT_ALONE, TRIJET_ALONE, RecordChecks, jet_towers,
                             random_jets, topo_settings, trijets_of)
from vymodel.record import REC_WORDS
from vytb.scenario import LONG, seed, spread_skews
from vytb.top import (EVENT_CLKS, LATENCY_AT_LOCK, PHASE_TRAILER, LaneFrame, assert_clean, check_counters, check_run,
                      split_segments)


# LATENCY, THROUGHPUT AND THE RECORD
def special_shapes():
    """A saturated triplet beside a forward trijet, and full forward rows."""
    sat = jet_towers([(0, 0, 1023, True), (63, 36, 900), (30, 18, 800), (2, 54, 700), (61, 9, 600)])
    full = Towers()
    for row in FORWARD_ROWS:
        full.et[row] = 1022
    return {10: sat.words(), 11: full.words()}


@cocotb.test()
async def test_topo_latency_and_throughput(dut):
    """Decision 116 clocks after the trailer at the lock and one event every 81 clocks with trijet and
    jet-MHT items firing; every record has 60 words back to back, format 4 and word 59 as the model, none
    dropped."""
    n = 150 if LONG else 24
    rng = np.random.default_rng(seed() * 911 + 23)
    patterns = [random_jets(rng, int(rng.integers(3, 11))) for _ in range(n)]
    s, _ = topo_settings(rng, patterns)
    runs = Sessions(dut, budget=6000 + 81 * (n + 30))
    shapes = special_shapes()
    words = [shapes.get(k, jet_towers(p).words()) for k, p in enumerate(patterns)]
    skews = spread_skews(rng)
    result = await runs.run(s, lambda k: words[k], n, lane_frame=lambda k, lane: LaneFrame(skew=skews[lane]),
                            record_timing=True)
    tb = runs.sc.tb
    latencies = {dec.cycle - (exp.phase0 + PHASE_TRAILER) for dec, exp in zip(tb.decisions.seen, result.expected)}
    dut._log.info(f"latency from the trailer at the lock over {len(result.expected)} events: {sorted(latencies)}")
    assert latencies == {LATENCY_AT_LOCK}, f"latency {latencies}"
    assert len(split_segments(tb.decisions.seen)) == 1, "decisions not one event apart"
    steps = {b.cycle - a.cycle for a, b in zip(tb.decisions.seen, tb.decisions.seen[1:])}
    assert steps == {EVENT_CLKS}, f"decision spacing {steps}"
    assert not any(result.dropped) and len(tb.records) == len(tb.decisions.seen), "record dropped"
    assert REC_WORDS == 60 and all(len(w) == 60 for _, w in tb.records), "records not of 60 words"
    events = sent(result)
    trijet_fired = sum(1 for exp in events if exp.result.fired & sum(1 << i for i in TRIJET_ALONE))
    jet_mht_fired = sum(1 for exp in events if exp.result.fired & sum(1 << i for i in JET_MHT_ALONE))
    dut._log.info(f"{len(events)} events: trijet items fired on {trijet_fired}, jet-MHT items on {jet_mht_fired}")
    require(trijet_fired and jet_mht_fired, "no trijet or no jet-MHT item fired")
    require(any(trijets_of(exp).max_code == CODE_SATURATED for exp in events), "no saturated triplet")
    checks = RecordChecks(dut._log, s.trijet_window)
    errors = checks.check(tb)
    checks.report()
    assert not errors, errors[:5]


@cocotb.test()
async def test_topo_record_drops(dut):
    """Heavy backpressure on 60-word records: a record that finds both slots of the buffer taken is dropped
    whole and counted, and the next record kept carries the drop bit."""
    n = 80 if LONG else 22
    rng = np.random.default_rng(seed() * 577 + 29)
    patterns = [random_jets(rng, int(rng.integers(3, 11))) for _ in range(n)]
    s, _ = topo_settings(rng, patterns)
    runs = Sessions(dut, backpressure=0.75, budget=12000 + 81 * (n + 30))
    words = [jet_towers(p).words() for p in patterns]
    result = await runs.run(s, lambda k: words[k], n, counters=True)
    tb = runs.sc.tb
    dropped = result.dropped
    dut._log.info(f"{sum(dropped)} of {len(dropped)} records dropped: {''.join('x' if d else '.' for d in dropped)}")
    require(any(dropped), "no record dropped at 75% backpressure")
    kept_after_drop = sum(1 for a, b in zip(dropped, dropped[1:]) if a and not b)
    require(kept_after_drop > 0, "no record kept after a dropped one")
    drop_bits = sum(1 for _, w in tb.records if w[0] >> 27 & 1)
    require(drop_bits == kept_after_drop, f"{drop_bits} records carry the drop bit, {kept_after_drop} follow a drop")
    checks = RecordChecks(dut._log, s.trijet_window)
    errors = checks.check(tb)
    checks.report()
    assert not errors, errors[:5]


@cocotb.test()
async def test_topo_two_records_held(dut):
    """The output stream stopped for four events just after a decision: the record in flight and the record
    of that decision fill both slots, the next records are dropped whole, and the first record kept after
    the stop carries the drop bit."""
    n = 24
    rng = np.random.default_rng(seed() * 1213 + 31)
    patterns = [random_jets(rng, int(rng.integers(3, 11))) for _ in range(n)]
    s, _ = topo_settings(rng, patterns)
    runs = Sessions(dut, budget=6000 + 81 * (n + 30))
    sc = runs.sc
    await sc.start(s)
    tb = sc.tb
    words = [jet_towers(p).words() for p in patterns]
    sc.send(n, lambda k, lane: LaneFrame(), towers_of=lambda k: words[k])
    await sc.run_at(0, 30)
    while len(tb.decisions.seen) < 4:
        await RisingEdge(dut.clk_i)
    stopped = len(tb.decisions.seen) - 1
    tb.sink.pause = True
    await ClockCycles(dut.clk_i, 4 * EVENT_CLKS)
    tb.sink.pause = False
    await tb.drain()
    result = check_run(tb)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    dropped = result.dropped
    dut._log.info(f"stream stopped after decision {stopped}; dropped "
                  f"{''.join('x' if d else '.' for d in dropped)}")
    require(not any(dropped[:stopped + 1]) and all(dropped[stopped + 1:stopped + 4]),
            f"decision {stopped} kept and the three after it dropped: {dropped}")
    after = dropped.index(False, stopped + 1)
    kept = sum(1 for d in dropped[:after] if not d)
    require(tb.records[kept][1][0] >> 27 & 1 and not any(w[0] >> 27 & 1 for _, w in tb.records[:kept]),
            "drop bit not on the first record kept after the stop alone")
