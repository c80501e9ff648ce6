import cocotb
from cocotb.triggers import RisingEdge, ReadOnly, ClockCycles

from backtb import (start, rng, cycle_now, skip, resolved, pack_fields, pack_array, pack_row_ctl, pack_tag,
                    unpack_tag, unpack_jet_list, CJET_SPEC, CJET_W, Jet, Failures, long_run, N_ROWS, ROW_LAST)
from vymodel.sort import jet_list

N_SLOTS = 18
EVENT_CLKS = 81
LAT_LIST = 7  # last row in to list out
ET_MAX = 0xFFFF


# STIMULUS
def phi_gap(a, b):
    d = abs(a - b)
    return min(d, 72 - d)


def random_row(r, most=14, ties=None):
    """Jets of one row as {phi: (et, sat)}, at least 5 phi apart like real local maxima."""
    count = r.choice([0, 0, 1, 1, 2, 3, 4, most]) if r.random() < 0.7 else r.randint(0, most)
    jets = {}
    tries = 0
    while len(jets) < count and tries < 400:
        tries += 1
        p = r.randint(0, 71)
        if all(phi_gap(p, q) >= 5 for q in jets):
            if ties and r.random() < 0.6:
                et = r.choice(ties)
            else:
                et = r.choice([r.randint(0, 300), r.randint(0, ET_MAX)])
            sat = r.random() < 0.03
            jets[p] = (ET_MAX if sat else et, sat)
    return jets


def dense_row(r):
    """One jet in each of the 18 slots, beyond what local maxima allow."""
    return {4 * s + r.randint(0, 3): (r.randint(0, 50), False) for s in range(N_SLOTS)}


def slot_word(r, jets):
    words = []
    for s in range(N_SLOTS):
        here = [p for p in jets if p // 4 == s]
        assert len(here) <= 1
        if here:
            et, sat = jets[here[0]]
            words.append(pack_fields(CJET_SPEC, dict(valid=1, sat=int(sat), phi=here[0], et=et)))
        elif r.random() < 0.3:
            # empty slot with stale fields
            words.append(pack_fields(CJET_SPEC, dict(valid=0, sat=r.randint(0, 1), phi=r.randint(0, 127),
                                                     et=r.randint(0, ET_MAX))))
        else:
            words.append(0)
    return pack_array(words, CJET_W)


def event_jets(rows):
    return [Jet(1, int(sat), row, phi, et) for row, jets in enumerate(rows) for phi, (et, sat) in jets.items()]


def random_event(r, kind):
    ties = [r.randint(0, 400) for _ in range(3)] + [ET_MAX]
    if kind == "sparse":
        rows = [random_row(r, most=2) if r.random() < 0.1 else {} for _ in range(N_ROWS)]
    elif kind == "ties":
        rows = [random_row(r, ties=ties) for _ in range(N_ROWS)]
        # the same ET and phi in many rows
        for row in r.sample(range(N_ROWS), 8):
            rows[row] = {7: (ties[0], False), 40: (ties[0], False)}
    elif kind == "dense":
        rows = [dense_row(r) for _ in range(N_ROWS)]
    elif kind == "empty":
        rows = [{} for _ in range(N_ROWS)]
    else:
        rows = [random_row(r) for _ in range(N_ROWS)]
    return rows


# CHECKS
class Scoreboard:
    def __init__(self, log):
        self.fail = Failures(log)
        self.log = log
        self.expected = {}
        self.events = 0

    def expect(self, cycle, tag, jets):
        self.expected[cycle + LAT_LIST] = (tag, jet_list(jets), len(jets))

    def observe(self, cycle, tag, got):
        want = self.expected.pop(cycle, None)
        if not self.fail.check(want is not None, f"cycle {cycle}: list_valid_o without an event {LAT_LIST} clocks before"):
            return
        tag_in, ref, count = want
        self.events += 1
        self.fail.check(unpack_tag(tag) == unpack_tag(tag_in), f"cycle {cycle}: tag {unpack_tag(tag)}, sent {unpack_tag(tag_in)}")
        for k in range(12):
            self.fail.check(got[k] == ref[k], f"cycle {cycle} ({count} jets) slot {k}: {got[k]}, model {ref[k]}")

    def finish(self):
        for cycle in sorted(self.expected):
            self.fail.check(False, f"cycle {cycle}: no list_valid_o {LAT_LIST} clocks after row {ROW_LAST}")
        self.log.info(f"{self.events} event lists checked")
        self.fail.done()


async def monitor(dut, board):
    while True:
        await RisingEdge(dut.list_valid_o)
        await ReadOnly()
        cycle = cycle_now()
        board.observe(cycle, int(dut.list_tag_o.value), unpack_jet_list(resolved(dut.list_o)))
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if resolved(dut.list_valid_o):
            board.observe(cycle + 1, int(dut.list_tag_o.value), unpack_jet_list(resolved(dut.list_o)))


async def run_events(dut, events):
    board = Scoreboard(dut._log)
    r = rng("driver")
    watcher = cocotb.start_soon(monitor(dut, board))
    for rows in events:
        tag = pack_tag(r.getrandbits(12), r.getrandbits(16), r.randint(0, 1))
        for row in range(N_ROWS):
            await RisingEdge(dut.clk_i)
            dut.row_ctl_i.value = pack_row_ctl(1, int(row == 0), int(row == N_ROWS - 1), row, tag)
            dut.jets_i.value = slot_word(r, rows[row])
        board.expect(cycle_now(), tag, event_jets(rows))
        await RisingEdge(dut.clk_i)
        dut.row_ctl_i.value = pack_row_ctl(0, 0, 0, r.randint(0, 63), r.getrandbits(29))
        dut.jets_i.value = slot_word(r, random_row(r))
        await skip(dut, EVENT_CLKS - N_ROWS - 1)
    await ClockCycles(dut.clk_i, LAT_LIST + 2)
    watcher.cancel()
    board.finish()


async def setup(dut):
    dut.row_ctl_i.value = 0
    dut.jets_i.value = 0
    await start(dut)


@cocotb.test()
async def directed_events(dut):
    """Empty event, one jet, ties in ET across rows and phi, phi 0 and 71, the top rows, saturated jets, ET 0."""
    await setup(dut)
    empty = [{} for _ in range(N_ROWS)]
    one = [{} for _ in range(N_ROWS)]
    one[ROW_LAST] = {71: (3, False)}
    ties = [{} for _ in range(N_ROWS)]
    for row in (0, 5, 10, 30, 55, 56, 60, ROW_LAST):
        ties[row] = {0: (100, False), 36: (100, False), 71: (100, False)}
    ties[20] = {10: (101, False)}
    sat = [{} for _ in range(N_ROWS)]
    sat[3] = {4: (ET_MAX, True), 20: (ET_MAX, False)}
    sat[40] = {4: (ET_MAX, True)}
    thirteen = [{} for _ in range(N_ROWS)]
    for k in range(13):
        thirteen[4 * k] = {(11 * k) % 72: (500 - k, False)}
    full = [{} for _ in range(N_ROWS)]
    full[17] = {5 * k: (1000 + (k % 3), False) for k in range(14)}
    zero = [{} for _ in range(N_ROWS)]
    zero[2] = {0: (0, False), 30: (0, False)}
    zero[9] = {12: (0, False)}
    zero[50] = {60: (1, False)}
    upper = [{} for _ in range(N_ROWS)]
    for row in range(ROW_LAST - 7, N_ROWS):
        upper[row] = {(9 * row) % 72: (3000 + row, False), (9 * row + 36) % 72: (3000 + row, row == ROW_LAST)}
    await run_events(dut, [empty, one, ties, sat, thirteen, full, upper, zero, empty])


@cocotb.test()
async def random_events(dut):
    """Random rows of up to 14 jets, events back to back 81 clocks apart."""
    await setup(dut)
    r = rng()
    count = 3000 if long_run() else 200
    kinds = ["random", "random", "sparse", "ties", "empty"]
    await run_events(dut, [random_event(r, r.choice(kinds)) for _ in range(count)])


@cocotb.test()
async def dense_rows(dut):
    """All 18 slots of every row valid, which the compaction allows but real rows never hold."""
    await setup(dut)
    r = rng()
    await run_events(dut, [random_event(r, "dense") for _ in range(4)])


@cocotb.test()
async def reset_mid_event(dut):
    """An event cut by a reset gives no list, and the events after it are sorted as usual."""
    await setup(dut)
    r = rng()
    board = Scoreboard(dut._log)
    watcher = cocotb.start_soon(monitor(dut, board))
    for cut in (1, 30, 55, ROW_LAST - 2):
        rows = random_event(r, "random")
        tag = pack_tag(5, 6, 0)
        for row in range(N_ROWS):
            await RisingEdge(dut.clk_i)
            dut.row_ctl_i.value = pack_row_ctl(1, int(row == 0), int(row == N_ROWS - 1), row, tag)
            dut.jets_i.value = slot_word(r, rows[row])
            if row == cut:
                dut.rst_ni.value = 0
            if row == cut + 2:
                dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        dut.row_ctl_i.value = 0
        await skip(dut, EVENT_CLKS)
    watcher.cancel()
    board.fail.check(board.events == 0, f"{board.events} lists from events cut by a reset")
    board.fail.done()
    await run_events(dut, [random_event(r, "random") for _ in range(5)])
