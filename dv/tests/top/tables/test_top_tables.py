import itertools

import cocotb
import numpy as np

import vytb  # noqa: F401
from tables.race_model import CLEAR_OFFSETS_OPEN, PHASE_DECISION, RaceModel, hot_read_options
from vymodel import frames, regs
from vymodel.calib import et_bin
from vytb.clock import cycle
from vytb.scenario import LONG, Scenario, hot_settings, menu_settings, nominal_through_search, seed, spread_skews
from vytb.top import EVENT_CLKS, N_PHI, N_ROWS, RELEASE_ROW0, LaneFrame, assert_clean, check_run, wait_decisions


# STIMULUS
def tower_map(placed):
    """Raw tower words with the given {(row, phi): ET} on an empty calorimeter."""
    raw = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    for (row, phi), et in placed.items():
        raw[row, phi] = frames.make_tower(int(et))
    return raw.astype(np.uint16)


def bins_by_row_mod4(settings):
    """Spread every eta bin over the whole event: row r uses bin r mod 4."""
    settings.calib_bin = [row % 4 for row in range(N_ROWS)]
    return settings


class TableRun:
    """One locked run with table accesses placed at phases of chosen events."""

    RUN_EVENT = 0
    RUN_PHASE = 10

    def __init__(self, dut, budget):
        self.dut = dut
        self.sc = Scenario(dut, backpressure=0.1, budget=budget)
        self.tb = self.sc.tb
        self.race = RaceModel(self.tb)
        self.reads = []            # (table, start, done, addr, value, expected or None)
        self.first_event = None
        self.first_skewed = None

    async def start(self, settings, n_events, towers_of):
        await self.sc.start(settings)
        skews = spread_skews(self.sc.rng)
        # The lock takes the latest header that a majority of lanes reaches, the skew-2 one with these
        # skews. Every lane sends its nominal header through the search, so that phase 0 is the
        # nominal header and the phases of every plan below are counted from it.
        lane_frame, self.first_skewed = nominal_through_search(
            self.sc, self.RUN_EVENT, self.RUN_PHASE, lambda k, lane: LaneFrame(skew=skews[lane]))
        self.sc.send(n_events, lane_frame, towers_of=towers_of)

    async def lock(self):
        await self.sc.run_at(self.RUN_EVENT, self.RUN_PHASE)
        first = await wait_decisions(self.tb, 1)
        offset = first.cycle - PHASE_DECISION - self.sc.base
        assert offset % EVENT_CLKS == 0, f"first decision at {first.cycle} is off the sender's event grid"
        self.first_event = offset // EVENT_CLKS
        assert self.first_event >= self.first_skewed, (f"first event decided is sender event {self.first_event}, "
                                                       f"sent at skew 0 before {self.first_skewed}")

    def check_lock(self, result):
        """The model's lock must put phase 0 on the nominal header that the plans count from."""
        if result.lock is not None:
            assert result.lock.first_event == self.sc.phase0(self.first_event), \
                (f"model lock with phase 0 at {result.lock.first_event}, the plans count from the nominal "
                 f"header at {self.sc.phase0(self.first_event)}")

    def phase0(self, index):
        """Phase 0 of the event index events after the second one decided."""
        return self.sc.phase0(self.first_event + 2 + index)

    async def at(self, index, phase):
        """Wait for a phase of an event. An access that waited for the rows to pass can push the
        next one past its phase, which is logged; every check uses the clocks seen."""
        target = self.phase0(index) + phase
        if cycle() > target:
            self.dut._log.info(f"phase {phase} of event {index} already passed, issued at phase "
                               f"{cycle() - self.phase0(index)}")
        await self.tb.wait_cycle(target)

    async def write(self, table, addr, value):
        start = cycle()
        done = await self.tb.write(addr, value)
        self.race.log_write(table, addr, value, start, done)
        return start, done

    async def hot_clear(self):
        start = cycle()
        done = await self.tb.write(regs.HOT_CLEAR, 1)
        self.race.log_clear(start, done)
        return start, done

    async def read(self, table, addr):
        """Read a table word. LUT and mask words must read as written, since no event changes them."""
        start = cycle()
        value = await self.tb.read(addr)
        expected = self.race.chains[table].read(addr) if table in self.race.chains else None
        self.reads.append((table, start, cycle(), addr, value, expected))
        return value

    async def finish(self, races_needed, tables):
        tb = self.tb
        await tb.drain()
        result = check_run(tb, prepare_model=self.race.install)
        errors = list(self.race.errors)
        for table, start, done, addr, value, expected in self.reads:
            if table == "hot":
                row, phi = (addr - 0x8000) // 512, (addr % 512) // 4
                options = hot_read_options(self.race.hot_states, start, done, row, phi)
                if value not in options.values():
                    errors.append(f"hot-tower word ({row}, {phi}) read at clocks {start} to {done} is "
                                  f"{value:#x}, the model allows {sorted(options.items())} (after event index)")
                else:
                    after = [index for index, option in options.items() if option == value]
                    self.dut._log.info(f"hot-tower word ({row}, {phi}) read at clocks {start} to {done}: "
                                       f"{value:#x}, the content after event {after} of {sorted(options)}")
            elif value != expected:
                errors.append(f"{table} word {addr:#06x} read at clocks {start} to {done} is {value:#x}, "
                              f"last written {expected:#x}")
        result.errors = errors + result.errors
        self.report(tables)
        assert_clean(self.dut, result)
        self.check_lock(result)
        races = [o for o in self.race.outcomes if any(o.choice[t] or o.bounds[t][0] < o.bounds[t][1]
                                                      for t in tables)]
        assert len(races) >= races_needed, (f"only {len(races)} events had a write of {tables} in flight, "
                                            f"the plan needs {races_needed}")
        return result

    def unseen_writes(self, table):
        """Writes whose value no event was bound to see, leaving out the first of two writes to
        one word back to back."""
        writes = self.race.chains[table].writes
        unseen = []
        for index, write in enumerate(writes):
            later = [j for j in range(index + 1, len(writes)) if writes[j].addr == write.addr]
            replaced = later[0] if later else len(writes)
            if replaced == index + 1 < len(writes) and writes[replaced].start <= write.done + 2:
                continue
            if not any(must > index and may <= replaced for must, may in
                       (o.bounds[table] for o in self.race.outcomes)):
                unseen.append(index)
        return unseen

    def report(self, tables):
        log = self.dut._log
        for o in self.race.outcomes:
            parts = []
            for table in tables:
                must, may = o.bounds[table]
                if must == may and not o.choice[table]:
                    continue
                seen = o.choice[table]
                parts.append(f"{table} writes {must} sure, {may} possible, rows saw {seen or must}")
            if parts:
                log.info(f"event at phase 0 {o.phase0}: " + "; ".join(parts)
                         + (f" ({o.options} contents fit)" if o.options > 1 else ""))
        for table in tables:
            for index, w in enumerate(self.race.chains[table].writes):
                log.info(f"{table} write {index}: {w.addr:#06x} = {w.value:#x} at clocks {w.start} to {w.done}")
        for table, start, done, addr, value, _ in self.reads:
            log.info(f"{table} read {addr:#06x} at clocks {start} to {done}: {value:#x}")


# CALIBRATION LUT
LUT_BIN = 2
LUT_ET_BIN = 14                # raw ET 256 to 383
LUT_ROWS = [2, 10, 18, 26, 34, 42, 50]
LUT_PHIS = [5, 20, 35, 50, 65, 8, 23]
LUT_CONTROLS = {(3, 40): (256, 384), (6, 60): (384, 512), (0, 30): (256, 384)}
MULTIPLIERS = [1536, 700, 1900, 1024, 1300, 850, 2200, 1111, 760, 1650, 980, 1420, 2047, 900, 1234]
OFFSETS = [37, -41, 120, 0, -7, 64, -90, 15, 201, -3, 55, -66, 8, 99, -25]


def lut_towers(rng):
    placed = {(row, phi): rng.integers(256, 384) for row, phi in zip(LUT_ROWS, LUT_PHIS)}
    for position, (low, high) in LUT_CONTROLS.items():
        placed[position] = rng.integers(low, high)
    return tower_map(placed)


# (event index, issue phase, action): M multiplier, O offset, MO both back to back,
# MM the multiplier twice back to back. A word is written again only after an
# event that is bound to see its last value, so that a lost write shows.
LUT_PLAN = [
    (0, 32, "M"), (3, 72, "O"), (6, 80, "M"), (9, 90, "MO"), (12, 98, "M"), (15, 106, "O"),
    (18, 114, "MM"), (21, 122, "M"), (24, 132, "MO"), (27, 144, "O"), (30, 160, "M"), (34, 32, "MM"),
    (37, 102, "MO"), (40, 176, "M"),
]


@cocotb.test()
async def test_lut_writes_race_events(dut):
    """Calibration LUT words written at clocks spread over events, before, during and after the
    rows of the written eta bin pass calibration: every jet takes the old or the new entry in
    stream order, every event released after a write takes the new one, and the rest of every
    record matches the model for the content seen."""
    run = TableRun(dut, budget=16000)
    settings = bins_by_row_mod4(menu_settings())
    rng = np.random.default_rng(71)
    assert et_bin(256) == et_bin(383) == LUT_ET_BIN and et_bin(384) == LUT_ET_BIN + 1
    n_events = 54
    await run.start(settings, n_events, lambda k: lut_towers(rng))
    await run.lock()
    assert run.first_event + 2 + LUT_PLAN[-1][0] + 4 < n_events
    values = {0: iter(MULTIPLIERS), 1: iter(OFFSETS)}
    for index, phase, action in LUT_PLAN:
        await run.at(index, phase)
        for k in {"M": [0], "O": [1], "MO": [0, 1], "MM": [0, 0]}[action]:
            value = next(values[k]) & (0x3FFFF if k == 0 else 0xFFFF)
            start, done = await run.write("lut", regs.lut_addr(LUT_BIN, LUT_ET_BIN, k), value)
            dut._log.info(f"LUT {'offset' if k else 'multiplier'} {value:#x} issued at phase {phase} of event "
                          f"{index}, done at phase {done - run.phase0(index)}")
    result = await run.finish(races_needed=8, tables=["lut"])
    unseen = run.unseen_writes("lut")
    assert not unseen, f"no event was bound to see LUT writes {unseen}, so their loss would pass"
    seen = {(c.row, c.phi) for exp in result.expected for c in exp.front.candidates}
    assert set(zip(LUT_ROWS, LUT_PHIS)) <= seen, "a LUT test tower is not a jet candidate"


# MANUAL MASK ARRAY
# toggled tower and the bits held in the same word, per written row
MASK_WORDS = {
    4: {"toggle": 12, "held": {25: 1}},       # word 0: phi 12 toggled, phi 25 held masked
    19: {"toggle": 45, "held": {60: 0}},      # word 1: phi 45 toggled, phi 60 held open
    34: {"toggle": 64, "held": {70: 1}},      # word 2: phi 64 toggled, phi 70 held masked
    49: {"toggle": 30, "held": {3: 0}},       # word 0: phi 30 toggled, phi 3 held open
}
MASK_CONTROL = (27, 50)


def mask_towers(rng):
    placed = {MASK_CONTROL: rng.integers(100, 900)}
    for row, spec in MASK_WORDS.items():
        placed[(row, spec["toggle"])] = rng.integers(100, 1000)
        for phi in spec["held"]:
            placed[(row, phi)] = rng.integers(100, 1000)
    return tower_map(placed)


def mask_value(row, toggled):
    spec = MASK_WORDS[row]
    bits = {spec["toggle"]: int(toggled), **spec["held"]}
    return sum(bit << (phi % 32) for phi, bit in bits.items())


# (event index, issue phase, rows written in that order). A word is written again
# only after an event that is bound to see its last value.
MASK_PLAN = [
    (0, 42, [4]), (1, 80, [19]), (2, 102, [34]), (3, 120, [49]), (4, 76, [4]), (5, 92, [19]),
    (6, 108, [34]), (7, 126, [49]), (10, 62, [4, 19, 34, 49]), (13, 102, [49, 34, 19, 4]),
    (16, 114, [4, 19, 34, 49]), (19, 102, [49, 34, 19, 4]), (22, 132, [4, 34]), (25, 162, [19, 49]),
]


@cocotb.test()
async def test_mask_writes_race_events(dut):
    """Manual mask words written while events are conditioned, with towers above threshold under
    the toggled bits and held bits beside them: each row is masked by the old or the new word in
    stream order, writes show in APB order, every event released after a write takes it."""
    run = TableRun(dut, budget=14000)
    settings = menu_settings()
    rng = np.random.default_rng(72)
    n_events = 40
    await run.start(settings, n_events, lambda k: mask_towers(rng))
    toggled = {row: False for row in MASK_WORDS}
    for row, spec in MASK_WORDS.items():
        _, setup_done = await run.write("mask", regs.mask_addr(row, spec["toggle"] // 32), mask_value(row, False))
    await run.lock()
    # stimulus check: the opening mask words land before the first event decided starts its release
    first_release = run.sc.phase0(run.first_event) + RELEASE_ROW0
    assert setup_done < first_release, f"opening mask writes ran to clock {setup_done}, release from {first_release}"
    assert run.first_event + 2 + MASK_PLAN[-1][0] + 4 < n_events
    for index, phase, rows in MASK_PLAN:
        await run.at(index, phase)
        for row in rows:
            toggled[row] = not toggled[row]
            start, done = await run.write("mask", regs.mask_addr(row, MASK_WORDS[row]["toggle"] // 32),
                                          mask_value(row, toggled[row]))
            dut._log.info(f"mask row {row} {'set' if toggled[row] else 'cleared'} at phases "
                          f"{start - run.phase0(index)} to {done - run.phase0(index)} of event {index}")
    result = await run.finish(races_needed=8, tables=["mask"])
    unseen = run.unseen_writes("mask")
    assert not unseen, f"no event was bound to see mask writes {unseen}, so their loss would pass"
    for row, spec in MASK_WORDS.items():
        got = await run.tb.read(regs.mask_addr(row, spec["toggle"] // 32))
        assert got == mask_value(row, toggled[row]), f"mask row {row} reads {got:#x} at the end"
    open_rows = [(row, spec["toggle"]) for row, spec in MASK_WORDS.items()]
    seen = {(c.row, c.phi) for exp in result.expected for c in exp.front.candidates}
    assert set(open_rows) <= seen, "a toggled tower never made a jet candidate"


# BACK-TO-BACK WRITES AND READS DURING EVENTS
B2B_MASK_ROW = 12
B2B_MASK_PHIS = (44, 58)       # both in word 1
B2B_MASK_STEPS = [(1, 0), (1, 1), (0, 1), (0, 0)]
HOT_EVERY = (30, 36)           # fires in every event
HOT_ALTERNATE = (46, 50)       # fires in odd events


def b2b_towers(rng, k):
    placed = {(row, phi): rng.integers(256, 384) for row, phi in zip(LUT_ROWS, LUT_PHIS)}
    for phi in B2B_MASK_PHIS:
        placed[(B2B_MASK_ROW, phi)] = rng.integers(100, 700)
    placed[(44, 66)] = rng.integers(100, 700)
    placed[HOT_EVERY] = 900
    placed[HOT_ALTERNATE] = 850 if k % 2 else 100
    return tower_map(placed)


def b2b_mask_value(step):
    return sum(bit << (phi % 32) for phi, bit in zip(B2B_MASK_PHIS, B2B_MASK_STEPS[step % 4]))


@cocotb.test()
async def test_back_to_back_writes_and_reads(dut):
    """One LUT word and one mask word written twice back to back at phases spread over events
    (old, first, second in order, then the second for good), LUT and mask words read back while
    their rows pass (the last written value), and hot-tower words read while events update them
    (the content before or after the update of any event in flight)."""
    run = TableRun(dut, budget=14000)
    settings = bins_by_row_mod4(menu_settings())
    settings.hot_enable = 1
    settings.hot_threshold = 800
    settings.hot_rise = 16
    settings.hot_fall = 4
    settings.hot_mask_level = 250
    settings.hot_release_level = 40
    rng = np.random.default_rng(73)
    n_events = 40
    await run.start(settings, n_events, lambda k: b2b_towers(rng, k))
    await run.lock()
    lut_m = regs.lut_addr(LUT_BIN, LUT_ET_BIN, 0)
    lut_o = regs.lut_addr(LUT_BIN, LUT_ET_BIN, 1)
    mask_word = regs.mask_addr(B2B_MASK_ROW, B2B_MASK_PHIS[0] // 32)
    hot_every = regs.hot_addr(*HOT_EVERY)
    hot_alternate = regs.hot_addr(*HOT_ALTERNATE)
    multipliers = iter(MULTIPLIERS)
    offsets = iter(OFFSETS)
    mask_step = [0]

    async def lut_pair(addr, values):
        for value in (next(values), next(values)):
            await run.write("lut", addr, value & (0x3FFFF if addr == lut_m else 0xFFFF))
        await run.read("lut", addr)

    async def mask_pair():
        for _ in range(2):
            await run.write("mask", mask_word, b2b_mask_value(mask_step[0]))
            mask_step[0] += 1
        await run.read("mask", mask_word)

    plan = [
        (0, 42, lambda: lut_pair(lut_m, multipliers)),
        (1, 72, lambda: run.read("hot", hot_every)),
        (1, 88, lambda: lut_pair(lut_m, multipliers)),
        (3, 72, lambda: run.read("hot", hot_alternate)),
        (3, 82, mask_pair),
        (4, 98, lambda: run.read("lut", lut_m)),
        (4, 162, lambda: run.read("hot", hot_every)),
        (5, 102, lambda: lut_pair(lut_m, multipliers)),
        (6, 92, mask_pair),
        (6, 152, lambda: run.read("hot", hot_every)),
        (7, 70, lambda: run.read("hot", hot_alternate)),
        (7, 102, lambda: run.read("hot", hot_every)),
        (7, 114, lambda: run.read("mask", mask_word)),
        (7, 142, lambda: run.read("lut", lut_m)),
        (8, 92, lambda: lut_pair(lut_o, offsets)),
        (9, 74, lambda: run.read("hot", hot_every)),
        (9, 104, lambda: run.read("hot", hot_alternate)),
        (10, 62, mask_pair),
        (11, 72, lambda: run.read("hot", hot_alternate)),
        (11, 112, lambda: run.read("hot", hot_every)),
        (12, 152, lambda: lut_pair(lut_m, multipliers)),
        (13, 92, mask_pair),
        (14, 68, lambda: run.read("hot", hot_every)),
    ]
    assert run.first_event + 2 + plan[-1][0] + 4 < n_events
    for index, phase, action in plan:
        await run.at(index, phase)
        await action()
    await run.finish(races_needed=8, tables=["lut", "mask"])
    last_m = await run.tb.read(lut_m)
    assert last_m == run.race.chains["lut"].read(lut_m), f"LUT multiplier reads {last_m:#x} at the end"
    hot_reads = [(start, done, value) for table, start, done, _, value, _ in run.reads if table == "hot"]
    values = {value for _, _, value in hot_reads}
    assert len(values) >= 4, f"hot-tower reads {sorted(values)}: too few distinct contents to mean anything"


# WRITES AT EVERY PHASE OF AN EVENT
# Write j is issued at the j-th phase of the sweep, at event 2j, so that a write
# held until the rows of its unit have passed still completes before the next one
# is issued. The record shows the table state of every row that has a jet, so an
# event whose rows saw a write land among them shows two states. The writes rotate
# over several words, so that every write is seen alone by some event before its
# word is written again. The long suite takes every phase, the ci seed every fourth.
SPLITS = {}               # table -> (events split for sure, events split in some fit, events in flight, writes)
SWEEP_ROWS = list(range(0, N_ROWS, 5))
SWEEP_PHIS = [(29 * i + 3) % N_PHI for i in range(len(SWEEP_ROWS))]
SWEEP_ET_BINS = (LUT_ET_BIN, LUT_ET_BIN + 1)
SWEEP_ET_RANGES = ((256, 384), (384, 512))


def sweep_phases():
    step = 1 if LONG else 4
    return list(range(seed() % step, EVENT_CLKS, step))


def sweep_lut_towers(rng):
    """One jet in every fifth row, in the two written ET bins by turns."""
    return tower_map({(row, phi): rng.integers(*SWEEP_ET_RANGES[index % 2])
                      for index, (row, phi) in enumerate(zip(SWEEP_ROWS, SWEEP_PHIS))})


def place_text(run, place):
    if place is None:
        return "by no event"
    outcome = run.race.outcomes[place[0]]
    index = (outcome.phase0 - run.phase0(0)) // EVENT_CLKS
    if place[1] is None:
        return f"from the start of event {index}" + ("" if place[2] is None else f" (first row using it {place[2]})")
    return f"by event {index} between rows {place[1]} and {place[2]}"


def split_report(dut, run, table, issued):
    """Log where each write completed and where the stream first saw it, and count the events
    that had a write of the table in flight and those whose rows saw two states of it."""
    race = run.race
    places = race.first_seen(table)
    done_phases = {}
    for index, (write, place) in enumerate(zip(race.chains[table].writes, places)):
        event = issued[index]
        p0 = run.phase0(event)
        done_phases.setdefault((write.done - run.phase0(0)) % EVENT_CLKS, []).append(write.start - p0)
        dut._log.info(f"{table} write {index} issued at phase {write.start - p0} of event {event}, done at "
                      f"phase {write.done - p0}, first seen {place_text(run, place)}")
    for phase, starts in sorted(done_phases.items()):
        dut._log.info(f"{table} writes done at phase {phase} (mod {EVENT_CLKS}) were issued at phases {starts}")
    in_flight = [o for o in race.outcomes if o.bounds[table][0] < o.bounds[table][1]]
    proven = [o for o in race.outcomes if o.proven_split[table]]
    possible = [o for o in race.outcomes if o.possible_split[table]]
    for o in possible:
        dut._log.info(f"event at phase 0 {o.phase0}: rows saw {o.choice[table]} of {table} writes "
                      f"({'every' if o.proven_split[table] else 'some'} fit of its record is split)")
    dut._log.info(f"{table}: {len(in_flight)} events had a write in flight, {len(proven)} were split among "
                  f"their rows for sure, {len(possible)} in some fit of the record, "
                  f"{len(race.chains[table].writes)} writes")
    SPLITS[table] = (len(proven), len(possible), len(in_flight), len(race.chains[table].writes))
    return race.check_order(table)


@cocotb.test()
async def test_lut_write_at_every_phase(dut):
    """Two LUT entries, each used by a jet in every tenth row, written at phases spread over the
    whole event (every phase long; multiplier and offset of each by turns): every fit of each record has the rows see
    the writes in stream order, the first rows seeing successive writes never go back, events
    released after a write see it, and the events split by a write are counted."""
    phases = sweep_phases()
    n_events = 2 * len(phases) + 16
    run = TableRun(dut, budget=4000 + EVENT_CLKS * (n_events + 20))
    settings = menu_settings()
    settings.calib_bin = [LUT_BIN] * N_ROWS
    rng = np.random.default_rng(seed() * 7 + 74)
    await run.start(settings, n_events, lambda k: sweep_lut_towers(rng))
    await run.lock()
    assert run.first_event + 2 + 2 * len(phases) + 4 < n_events
    multipliers = itertools.cycle(MULTIPLIERS)
    offsets = itertools.cycle(OFFSETS)
    issued = []
    assert all(et_bin(low) == et_bin(high - 1) == entry for entry, (low, high) in zip(SWEEP_ET_BINS,
                                                                                   SWEEP_ET_RANGES))
    for index, phase in enumerate(phases):
        await run.at(2 * index, phase)
        k = index // 2 % 2
        value = next(multipliers) if k == 0 else next(offsets) & 0xFFFF
        await run.write("lut", regs.lut_addr(LUT_BIN, SWEEP_ET_BINS[index % 2], k), value)
        issued.append(2 * index)
    result = await run.finish(races_needed=len(phases), tables=["lut"])
    order = split_report(dut, run, "lut", issued)
    assert not order, "; ".join(order)
    unseen = run.unseen_writes("lut")
    assert not unseen, f"no event was bound to see LUT writes {unseen}, so their loss would pass"
    rows = {c.row for exp in result.expected for c in exp.front.candidates}
    assert set(SWEEP_ROWS) <= rows, f"rows {sorted(set(SWEEP_ROWS) - rows)} have no jet candidate"


# mask bursts: three sets of four rows by turns, one jet tower under a toggled bit in each row
BURST_SETS = [[5, 19, 34, 50], [0, 14, 29, 45], [10, 24, 40, N_ROWS - 1]]
BURST_PHI = {row: (23 * row) % N_PHI for rows in BURST_SETS for row in rows}


def burst_towers(rng):
    return tower_map({(row, phi): rng.integers(200, 900) for row, phi in BURST_PHI.items()})


@cocotb.test()
async def test_mask_burst_at_every_phase(dut):
    """Four mask words, each over a jet tower, toggled in one burst issued at phases spread over
    the whole event (every phase long), three sets of rows by turns and the rows of a burst in falling or rising
    order: every fit of each record has the rows see the writes in stream order, never back,
    events released after a burst see it whole, and the events split by a burst are counted."""
    phases = sweep_phases()
    n_events = 2 * len(phases) + 16
    run = TableRun(dut, budget=4000 + EVENT_CLKS * (n_events + 20))
    settings = menu_settings()
    rng = np.random.default_rng(seed() * 7 + 75)
    await run.start(settings, n_events, lambda k: burst_towers(rng))
    await run.lock()
    assert run.first_event + 2 + 2 * len(phases) + 4 < n_events
    masked = dict.fromkeys(BURST_PHI, False)
    issued = []
    for index, phase in enumerate(phases):
        await run.at(2 * index, phase)
        for row in sorted(BURST_SETS[index % 3], reverse=index % 2 == 0):
            masked[row] = not masked[row]
            phi = BURST_PHI[row]
            await run.write("mask", regs.mask_addr(row, phi // 32), int(masked[row]) << (phi % 32))
            issued.append(2 * index)
    result = await run.finish(races_needed=len(phases), tables=["mask"])
    order = split_report(dut, run, "mask", issued)
    assert not order, "; ".join(order)
    unseen = run.unseen_writes("mask")
    assert not unseen, f"no event was bound to see mask writes {unseen}, so their loss would pass"
    for row, phi in BURST_PHI.items():
        got = await run.tb.read(regs.mask_addr(row, phi // 32))
        assert got == int(masked[row]) << (phi % 32), f"mask row {row} reads {got:#x} at the end"
    seen = {(c.row, c.phi) for exp in result.expected for c in exp.front.candidates}
    assert set(BURST_PHI.items()) <= seen, "a toggled tower never made a jet candidate"


# HOT_CLEAR AROUND THE START OF CONDITIONING
# A tower fires in every event, so its mask bit is set from the second event on.
# Clear j is written at phase CLEAR_PHASES[j] of event 3j: taken by that event, the
# next event is conditioned without the mask; taken by the next event, the one after.
HOT_TOWER = (30, 36)
HOT_BACKGROUND = [(8, 10), (20, 60), (44, 25), (50, 50)]
CLEAR_PHASES_CI = [42, 62, 66, 68, 69, 70, 71, 72, 73, 74, 78, 86, 98, 102, 103, 104]
CLEAR_PHASES_LONG = list(range(42, 122))
DOUBLE_CLEAR = 0          # clear index written twice back to back


def clear_towers(rng):
    placed = {position: rng.integers(100, 700) for position in HOT_BACKGROUND}
    placed[HOT_TOWER] = 1000
    return tower_map(placed)


async def read_counters(tb):
    return {addr: await tb.read(addr) for addr in regs.counter_addresses()}


def counter_errors(result, got):
    want = dict.fromkeys(regs.counter_addresses(), 0)
    for exp, dropped in zip(result.expected, result.dropped):
        add = regs.event_counts(exp.verdicts, exp.cond, exp.masks_set, exp.masks_released, exp.result, dropped)
        for addr, value in add.items():
            want[addr] += value
    return [f"counter {addr:#06x} reads {got[addr]}, model {want[addr]}" for addr in sorted(want)
            if got[addr] != want[addr]]


@cocotb.test()
async def test_hot_clear_at_conditioning_start(dut):
    """HOT_CLEAR written at phases 42 to 121 of events (every phase long), across the clocks at
    which conditioning can start, and once twice back to back: each clear is taken by the first
    event that starts its conditioning after it, with one start offset for every clear, the
    next event is conditioned without the cleared mask bit, two clears merge, hot-tower words
    read right after each clear are the content before or after an update in flight, and every
    counter matches the model."""
    phases = CLEAR_PHASES_LONG if LONG else CLEAR_PHASES_CI
    n_events = 3 * len(phases) + 16
    run = TableRun(dut, budget=6000 + EVENT_CLKS * (n_events + 20))
    settings = hot_settings()
    rng = np.random.default_rng(seed() * 7 + 76)
    await run.start(settings, n_events, lambda k: clear_towers(rng))
    await run.lock()
    assert run.first_event + 2 + 3 * len(phases) + 4 < n_events
    issued = []
    for index, phase in enumerate(phases):
        await run.at(3 * index, phase)
        for _ in range(2 if index == DOUBLE_CLEAR else 1):
            await run.hot_clear()
            issued.append(3 * index)
        await run.read("hot", regs.hot_addr(*HOT_TOWER))
    tb = run.tb
    await tb.drain()
    result = check_run(tb, prepare_model=run.race.install)
    result.errors = run.race.errors + result.errors
    race = run.race
    worlds = race.worlds
    for table, start, done, addr, value, _ in run.reads:
        row, phi = (addr - 0x8000) // 512, (addr % 512) // 4
        fits = [index for index, world in enumerate(worlds)
                if value in hot_read_options(race.world_hot_states(world), start, done, row, phi).values()]
        if not fits:
            options = hot_read_options(race.hot_states, start, done, row, phi)
            result.errors.append(f"hot-tower word ({row}, {phi}) read at clocks {start} to {done} is {value:#x}, "
                                 f"the model allows {sorted(options.items())} (after event index)")
        worlds = [worlds[i] for i in fits] or worlds
    assert_clean(dut, result)
    run.check_lock(result)

    got = await read_counters(tb)
    counter_fits = []
    for index, world in enumerate(race.worlds):
        if world not in worlds:
            continue
        race.apply_reading(index)
        if not counter_errors(result, got):
            counter_fits.append(world)
    if not counter_fits:
        race.apply_reading(race.worlds.index(worlds[0]))
        for text in counter_errors(result, got)[:20]:
            dut._log.error(text)
        assert False, "counters differ from the model in every HOT_CLEAR reading still open"

    world = counter_fits[0]
    offsets = sorted(set().union(*(w.offsets for w in counter_fits)))
    takers = race.clear_takers(world)
    open_window = 0
    for index, ((start, done), event, taker) in enumerate(zip(race.clears, issued, takers)):
        p0 = run.phase0(event)
        took = (race.expected[taker].phase0 - run.phase0(0)) // EVENT_CLKS if taker is not None else None
        either = min(CLEAR_OFFSETS_OPEN) <= done - p0 <= max(CLEAR_OFFSETS_OPEN)
        open_window += either
        dut._log.info(f"HOT_CLEAR {index} issued at phase {start - p0} of event {event}, done at phase {done - p0}"
                      f", taken by event {took}{' (inside the open window)' if either else ''}")
    dut._log.info(f"conditioning starts at offset {offsets[0]} to {offsets[-1]} from phase 0 in the readings "
                  f"that fit, {len(counter_fits)} reading(s) open at the end; {open_window} clears completed "
                  f"where either event may take them")
    planned = sum(1 for phase in phases if phase in CLEAR_OFFSETS_OPEN)
    assert open_window >= max(1, planned // 2), (f"only {open_window} clears fell where either event may take "
                                                 f"them, {planned} planned")
    hot_reads = {value for table, _, _, _, value, _ in run.reads}
    assert len(hot_reads) >= 2, f"hot-tower reads {sorted(hot_reads)}: every read saw one content"


@cocotb.test()
async def test_row_split_reached(dut):
    """The sweeps above saw at least one event whose rows were split by a LUT write and one
    split by a mask write, since a rule check that never meets a split proves nothing of it."""
    missing = [table for table in ("lut", "mask") if table not in SPLITS]
    assert not missing, f"the sweeps of {missing} did not finish, so no split was counted"
    for table, (proven, possible, in_flight, writes) in SPLITS.items():
        dut._log.info(f"{table}: {writes} writes, {in_flight} events with one in flight, {proven} split for "
                      f"sure, {possible} split in some fit")
    unsplit = [table for table, counts in SPLITS.items() if counts[0] == 0]
    assert not unsplit, (f"no event had its rows split by a write of {unsplit}: every write completed outside "
                         f"the rows of the events in flight (see the done phases logged by the sweeps)")
