import cocotb

from forward.forward_bench import Sessions, Towers, always_settings, patterns_decided, require, sent
from vymodel.geometry import N_ROWS, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST
from vytb.scenario import LONG

LEAD_IN = 8   # events sent before the lock is sure to be taken


def listed(exp):
    return [(j.row, j.phi, j.et) for j in exp.result.jets if j.valid]


def jet_menu():
    s = always_settings()
    s.jet_cond[0].eta_min, s.jet_cond[0].eta_max = 0, ROW_CENTRAL_FIRST - 1
    s.jet_cond[1].eta_min, s.jet_cond[1].eta_max = ROW_CENTRAL_LAST + 1, N_ROWS - 1
    s.jet_cond[2].eta_min, s.jet_cond[2].eta_max = ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST
    s.jet_cond[2].et = 100
    s.ht_eta_min, s.ht_eta_max = ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST
    s.ht_threshold[0] = 90
    s.window[0].deta_low, s.window[0].deta_high = 5, 15
    terms = [dict(use_jet=1, jet_sel=0, jet_min=1), dict(use_jet=1, jet_sel=1, jet_min=1),
             dict(use_jet=1, jet_sel=2, jet_min=2), dict(use_ht=1, ht_sel=0),
             dict(use_mass=1, win_sel=0, win_min=1)]
    for item, fields in zip(s.item[1:], terms):
        for name, value in fields.items():
            setattr(item, name, value)
    return s


def cycling(patterns):
    words = [p.words() for p in patterns]
    return lambda k: words[k % len(words)]


# FORWARD ROWS AND PHI WRAP
def forward_patterns():
    return [
        Towers().blob(0, 70, 500).blob(63, 1, 400).blob(31, 35, 300),
        Towers().blob(1, 71, 450).blob(62, 0, 350).blob(20, 30, 250),
        Towers().blob(2, 0, 420).blob(61, 71, 380).blob(40, 36, 260),
        Towers().blob(3, 1, 410).blob(60, 70, 390).blob(10, 36, 200),
        # centres beside a boundary with their windows reaching across it
        Towers().blob(4, 70, 500, width=2.0).blob(59, 1, 480, width=2.0).blob(3, 35, 300, width=2.0)
        .blob(60, 36, 320, width=2.0),
        Towers().blob(3, 71, 333, width=2.0).blob(4, 30, 444, width=2.0).blob(60, 0, 355, width=2.0)
        .blob(59, 40, 366, width=2.0),
    ]


EXPECTED_CENTRES = [
    {(0, 70), (63, 1), (31, 35)}, {(1, 71), (62, 0), (20, 30)}, {(2, 0), (61, 71), (40, 36)},
    {(3, 1), (60, 70), (10, 36)}, {(4, 70), (59, 1), (3, 35), (60, 36)}, {(3, 71), (4, 30), (60, 0), (59, 40)},
]


@cocotb.test()
async def test_forward_rows_and_phi_wrap(dut):
    """Jets in every forward row and beside both central-forward boundaries, at phi 70, 71, 0 and 1."""
    runs = Sessions(dut)
    patterns = forward_patterns()
    n = LEAD_IN + (6 if LONG else 2) * len(patterns)
    result = await runs.run(jet_menu(), cycling(patterns), n)
    seen = patterns_decided(result, len(patterns))
    require(sorted(seen) == list(range(len(patterns))), f"patterns decided {sorted(seen)}")
    rows = set()
    for index, exps in seen.items():
        for exp in exps:
            centres = {(r, p) for r, p, _ in listed(exp)}
            require(centres == EXPECTED_CENTRES[index], f"pattern {index} lists {sorted(centres)}")
            rows |= {r for r, _ in centres}
    require(set(range(4)) | set(range(60, 64)) <= rows, f"rows listed {sorted(rows)}")
    fired = {exp.result.fired for exps in seen.values() for exp in exps}
    dut._log.info(f"items fired per event: {sorted(hex(f) for f in fired)}")


# TIE RULE ACROSS A BOUNDARY
TIE_PATTERNS = [
    Towers().put(3, 10, 300).put(4, 10, 300).put(59, 40, 280).put(60, 40, 280).put(3, 71, 260).put(4, 0, 260),
    Towers().put(0, 30, 310).put(0, 31, 310).put(63, 71, 290).put(63, 0, 290).put(60, 20, 270).put(59, 21, 270)
    .put(56, 50, 250).put(60, 50, 250),
]
# The earlier tower of an equal pair wins: lower row, or lower phi in the same row (phi 71 before 0).
# Rows 56 and 60 are 4 apart, so they are still neighbours.
TIE_WINNERS = [
    {(3, 10), (59, 40), (3, 71)},
    {(0, 30), (63, 71), (59, 21), (56, 50)},
]


@cocotb.test()
async def test_forward_equal_neighbours(dut):
    """Equal-ET towers across the central-forward boundaries and the phi wrap, resolved by the tie rule."""
    runs = Sessions(dut)
    n = LEAD_IN + 2 * len(TIE_PATTERNS)
    result = await runs.run(jet_menu(), cycling(TIE_PATTERNS), n)
    seen = patterns_decided(result, len(TIE_PATTERNS))
    require(sorted(seen) == [0, 1], f"patterns decided {sorted(seen)}")
    for index, exps in seen.items():
        for exp in exps:
            centres = {(r, p) for r, p, _ in listed(exp)}
            assert centres == TIE_WINNERS[index], \
                f"tie pattern {index}: model lists {sorted(centres)}, the tie rule gives {sorted(TIE_WINNERS[index])}"


# SEED-ROW RANGE (DR17)
def dr17_towers():
    """Twelve jets in row 2, 5 phi apart, and single towers of 50 at rows 30 and 40.

    A forward jet is a tower of 40 with one of 30 two phi later. Each centre lies in its
    neighbours' pile-up strips, so a jet between two others keeps 60."""
    t = Towers()
    for k in range(12):
        t.put(2, 5 * k, 40).put(2, 5 * k + 2, 30)
    return t.put(30, 10, 50).put(40, 50, 50)


@cocotb.test()
async def test_dr17_forward_jets_fill_list(dut):
    """DR17: with the reset seed rows the list holds the 12 forward jets, with 4 to 59 the central dijet."""
    runs = Sessions(dut)
    words = dr17_towers().words()
    n = LEAD_IN + (8 if LONG else 3)
    for seed_min, seed_max in ((0, N_ROWS - 1), (ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST)):
        s = jet_menu()
        s.seed_row_min, s.seed_row_max = seed_min, seed_max
        result = await runs.run(s, lambda k: words, n)
        require(sent(result), "no event decided")
        for exp in sent(result):
            jets_listed = listed(exp)
            masses = exp.result.masses
            if seed_min == 0:
                require(len(jets_listed) == 12 and all(r == 2 for r, _, _ in jets_listed),
                        f"reset range lists {jets_listed}")
                require(all(et >= 60 for _, _, et in jets_listed), f"forward jet ETs {jets_listed}")
                require(exp.result.sums.ht == 0 and masses.win_count[0] == 0,
                        f"HT {exp.result.sums.ht}, window {masses.win_count[0]}")
            else:
                require(sorted(jets_listed) == [(30, 10, 50), (40, 50, 50)], f"range 4-59 lists {jets_listed}")
                require(exp.result.sums.ht == 100 and masses.win_count[0] == 1,
                        f"HT {exp.result.sums.ht}, window {masses.win_count[0]}")
        last = sent(result)[-1]
        dut._log.info(f"seed rows {seed_min}-{seed_max}: {len(sent(result))} events, items "
                      f"{hex(last.result.fired)}, list {listed(last)}")


def range_towers():
    t = Towers()
    for row, phi in RANGE_JETS:
        t.put(row, phi, 100 + row)
    return t


RANGE_JETS = [(2, 0), (3, 10), (4, 20), (5, 30), (58, 40), (59, 50), (60, 60), (61, 70)]
RANGES = [(3, 3), (4, 4), (59, 59), (60, 60), (3, 4), (59, 60), (40, 20)]


@cocotb.test()
async def test_seed_row_range_edges(dut):
    """SEED_ROW_MIN and MAX at single rows, at each boundary (3, 4, 59, 60), and with min above max."""
    runs = Sessions(dut)
    words = range_towers().words()
    n = LEAD_IN + 2
    ranges = RANGES + ([(0, 2), (61, 63), (0, 0), (63, 63), (5, 58)] if LONG else [])
    for seed_min, seed_max in ranges:
        s = jet_menu()
        s.seed_row_min, s.seed_row_max = seed_min, seed_max
        result = await runs.run(s, lambda k: words, n)
        require(sent(result), "no event decided")
        want = {(r, p) for r, p in RANGE_JETS if seed_min <= r <= seed_max}
        for exp in sent(result):
            got = {(r, p) for r, p, _ in listed(exp)}
            assert got == want, f"seed rows {seed_min}-{seed_max}: model lists {sorted(got)}, expected {sorted(want)}"
        dut._log.info(f"seed rows {seed_min}-{seed_max}: {len(sent(result))} events, list {sorted(want)}")
