import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests" / "top"))

from vymodel import clusters, frames, towers  # noqa: E402
from vymodel.backend import Backend  # noqa: E402
from vymodel.clusters import Candidate, iso_et_bin  # noqa: E402
from vymodel.menu import Menu, cond_counts  # noqa: E402
from vymodel.settings import Settings  # noqa: E402
from vymodel.sums import Sums  # noqa: E402
from vymodel.mass import Masses  # noqa: E402
from vymodel.sort import EMPTY  # noqa: E402
from vymodel.types import EventFront  # noqa: E402
from vymodel.geometry import N_PHI, N_ROWS, ROW_CENTRAL_FIRST, ROW_CENTRAL_LAST  # noqa: E402

CALIB_BIN = Settings().calib_bin     # floor(row / 4)


def blank():
    return np.zeros((N_ROWS, N_PHI), dtype=np.int64)


def towers_of(values):
    et = blank()
    for (row, phi), value in values.items():
        et[row, phi % N_PHI] = value
    return et


def find(et, sat=None, em=None, eg_seed=0, tau_seed=0, eg_table=None, tau_table=None):
    """Candidates of conditioned towers; by default a tower is saturated exactly at 1,023."""
    sat = et == 1023 if sat is None else sat
    em = np.ones((N_ROWS, N_PHI), dtype=bool) if em is None else em
    eg_table = clusters.full_table() if eg_table is None else eg_table
    tau_table = clusters.full_table() if tau_table is None else tau_table
    return clusters.find_candidates(et, sat, em, CALIB_BIN, eg_seed, tau_seed, eg_table, tau_table)


def listed(entries):
    return [(c.row, c.phi, c.et) for c in entries if c is not None]


def slot_of(event, kind, row, phi):
    return getattr(event, f"{kind}_slots")[row][phi // 2]


# ET BINS
def test_iso_et_bin_edges():
    assert [iso_et_bin(f) for f in (0, 3, 4, 7, 8)] == [0, 0, 1, 1, 2]
    assert [iso_et_bin(f) for f in (11, 12, 15, 16, 23, 24)] == [2, 3, 3, 4, 4, 5]
    assert [iso_et_bin(f) for f in (383, 384, 511, 512, 767, 768)] == [12, 13, 13, 14, 14, 15]
    assert [iso_et_bin(f) for f in (1023, 2046, 9207, 16383)] == [15, 15, 15, 15]
    bins = [iso_et_bin(f) for f in range(1 << 14)]
    assert bins == sorted(bins) and set(bins) == set(range(16))


def test_et_bin_selects_table_entry_767_768():
    # seed 400 with an edge neighbour of 367 or 368 and a diagonal tower of 5:
    # e/gamma ET 767 (bin 14) or 768 (bin 15), isolation sum 5, row 20 in eta bin 5
    table = clusters.full_table()
    table[5][14] = 4
    table[5][15] = 5
    for edge, field, iso in ((367, 767, 0), (368, 768, 1)):
        event = find(towers_of({(20, 10): 400, (20, 11): edge, (21, 11): 5}), eg_table=table)
        assert listed(event.eg_list) == [(20, 10, field)]
        assert event.eg_list[0].iso_sum == 5 and event.eg_list[0].iso == iso


# SEEDS, SUMS AND ISOLATION
def test_isolated_electron():
    et = towers_of({(20, 30): 40, (20, 31): 10, (21, 30): 5, (19, 30): 8, (21, 31): 4, (22, 32): 3,
                    (24, 34): 6, (20, 35): 30})
    event = find(et, eg_seed=20, tau_seed=20)
    # e/gamma: 40 + max(8, 5, 0, 10) = 50, 5x5 sum 70; the other seed 30 alone in its 5x5
    assert event.eg_list[0] == Candidate(20, 30, 50, 0, 1, 20, 50)
    assert event.eg_list[1] == Candidate(20, 35, 30, 0, 1, 0, 30)
    assert event.eg_list[2:] == [None] * 10
    # tau: 3x3 sum 67, 9x9 sum 76; 3x3 sum 30, 9x9 sum 10 + 4 + 3 + 6 + 30 = 53
    assert event.tau_list[0] == Candidate(20, 30, 67, 0, 1, 9, 67)
    assert event.tau_list[1] == Candidate(20, 35, 30, 0, 1, 23, 30)
    assert (event.eg_found, event.tau_found) == (2, 2)
    # seed (24, 34) of 6 is below both thresholds
    assert all(c is None for c in event.eg_slots[24]) and all(c is None for c in event.tau_slots[24])
    assert event.eg_slots[20][15].phi == 30 and event.eg_slots[20][17].phi == 35
    assert sum(c is not None for row in event.eg_slots for c in row) == 2

    # row 20 is in eta bin 5; ET 50 in bin 7, 67 in bin 8, 30 in bin 5
    eg_table, tau_table = clusters.full_table(), clusters.full_table()
    eg_table[5][7] = 20
    tau_table[5][8] = 9
    tau_table[5][5] = 22
    event = find(et, eg_seed=20, tau_seed=20, eg_table=eg_table, tau_table=tau_table)
    assert event.eg_list[0].iso == 1 and event.tau_list[0].iso == 1
    assert event.tau_list[1].iso == 0 and event.eg_list[1].iso == 1
    eg_table[5][7] = 19
    tau_table[5][8] = 8
    event = find(et, eg_seed=20, tau_seed=20, eg_table=eg_table, tau_table=tau_table)
    assert event.eg_list[0].iso == 0 and event.tau_list[0].iso == 0
    # isolation is a flag: nothing is removed
    assert listed(event.eg_list) == [(20, 30, 50), (20, 35, 30)]

    # seed thresholds are inclusive, and e/gamma needs the em bit of the seed only
    event = find(et, eg_seed=40, tau_seed=41)
    assert listed(event.eg_list) == [(20, 30, 50)]
    assert listed(event.tau_list) == []
    em = np.ones((N_ROWS, N_PHI), dtype=bool)
    em[20, 31] = em[21, 30] = False
    em[20, 35] = False
    event = find(et, em=em, eg_seed=20, tau_seed=20)
    assert listed(event.eg_list) == [(20, 30, 50)]
    assert listed(event.tau_list) == [(20, 30, 67), (20, 35, 30)]


def test_equal_neighbours_tie_rule():
    # the earlier tower of an equal pair (lower row, then lower phi) is the seed
    et = towers_of({(10, 5): 20, (10, 6): 20,          # in phi
                    (30, 40): 20, (31, 40): 20,        # in eta
                    (40, 10): 20, (41, 11): 20,        # diagonal
                    (45, 20): 20, (46, 19): 20})       # other diagonal
    event = find(et)
    seeds = [(10, 5, 40), (30, 40, 40), (40, 10, 20), (45, 20, 20)]
    assert sorted(listed(event.eg_list)) == sorted(seeds)
    # tau ET is the whole 3x3, so both towers of every pair
    assert sorted(listed(event.tau_list)) == [(10, 5, 40), (30, 40, 40), (40, 10, 40), (45, 20, 40)]
    # list order on equal ET: row, then phi
    assert listed(event.tau_list) == [(10, 5, 40), (30, 40, 40), (40, 10, 40), (45, 20, 40)]
    assert listed(event.eg_list) == [(10, 5, 40), (30, 40, 40), (40, 10, 20), (45, 20, 20)]
    # a later neighbour one higher takes the seed away, an earlier one lower leaves it
    for (dr, dp) in clusters.LATER:
        et = towers_of({(28, 1): 9, (28 + dr, 1 + dp): 10})
        assert listed(find(et).tau_list) == [(28 + dr, (1 + dp) % N_PHI, 19)], (dr, dp)
    for (dr, dp) in clusters.EARLIER:
        et = towers_of({(28, 1): 9, (28 + dr, 1 + dp): 8})
        assert listed(find(et).tau_list) == [(28, 1, 17)], (dr, dp)
        et = towers_of({(28, 1): 9, (28 + dr, 1 + dp): 9})
        assert listed(find(et).tau_list) == [(28 + dr, (1 + dp) % N_PHI, 18)], (dr, dp)
    # a full ring of equal towers in one row has no seed
    et = blank()
    et[30, :] = 50
    assert find(et).tau_found == 0


def test_phi_wrap():
    et = towers_of({(12, 71): 30, (12, 0): 30, (13, 1): 5,
                    (33, 0): 50, (33, 71): 49, (34, 71): 49})
    event = find(et)
    # (12, 71) has (12, 0) as its later phi neighbour, so it is the seed of the pair
    assert event.eg_slots[12][35] == Candidate(12, 71, 60, 0, 1, 5, 60)
    assert event.tau_slots[12][35] == Candidate(12, 71, 60, 0, 1, 5, 60)
    assert event.eg_slots[12][0] is None
    # (33, 0) beats (33, 71) as its earlier phi neighbour; 3x3 and 5x5 sums 148
    assert event.eg_slots[33][0] == Candidate(33, 0, 99, 0, 1, 49, 99)
    assert event.tau_slots[33][0] == Candidate(33, 0, 148, 0, 1, 0, 148)
    assert event.eg_slots[33][35] is None and event.eg_slots[34][35] is None
    assert (event.eg_found, event.tau_found) == (2, 2)


def test_rows_4_and_59():
    # the outermost central rows, with the forward rows beside them empty
    et = towers_of({(4, 10): 100, (5, 10): 100,
                    (4, 20): 9, (4, 21): 9,
                    (4, 30): 5, (5, 29): 5,
                    (59, 60): 80, (58, 60): 50,
                    (59, 0): 7,
                    (59, 5): 20, (58, 4): 20})
    event = find(et)
    assert listed(event.eg_list) == [(4, 10, 200), (59, 60, 130), (58, 4, 20), (4, 20, 18), (59, 0, 7),
                                     (4, 30, 5)]
    assert listed(event.tau_list) == [(4, 10, 200), (59, 60, 130), (58, 4, 40), (4, 20, 18), (4, 30, 10),
                                      (59, 0, 7)]
    assert (event.eg_found, event.tau_found) == (6, 6)
    # empty forward rows add nothing to the sums
    assert event.eg_list[0].iso_sum == 0 and event.tau_list[0].iso_sum == 0
    assert event.eg_list[1].iso_sum == 0 and event.tau_list[1].iso_sum == 0
    # (58, 4) has 20 on its later diagonal (59, 5), which is no edge neighbour, and
    # (59, 0) of 7 in its 9x9
    assert event.eg_list[2].iso_sum == 20 and event.tau_list[2].iso_sum == 7
    assert event.eg_list[4].iso_sum == 0 and event.tau_list[5].iso_sum == 20
    # (4, 30) has 5 on its later diagonal
    assert event.eg_list[5].iso_sum == 5


# SATURATION (DR11)
def test_lone_saturated_seed():
    event = find(towers_of({(45, 10): 1023}))
    assert event.eg_list[0] == Candidate(45, 10, 16383, 1, 1, 0, 1023)
    assert event.tau_list[0] == Candidate(45, 10, 16383, 1, 1, 0, 1023)
    # two saturated towers side by side: the earlier is the seed, e/gamma ET 2,046
    event = find(towers_of({(45, 10): 1023, (45, 11): 1023}))
    assert event.eg_list[0] == Candidate(45, 10, 16383, 1, 1, 0, 2046)
    assert event.tau_list[0] == Candidate(45, 10, 16383, 1, 1, 0, 2046)
    assert event.eg_found == 1


def test_saturated_seed_iso_from_raw_et():
    et = towers_of({(27, 40): 1023, (27, 41): 500, (28, 40): 20, (26, 39): 7})
    # e/gamma ET 1,023 + 500, 5x5 sum 1,550; tau ET 1,550, 9x9 sum 1,550
    table = clusters.full_table()
    table[6][15] = 27                   # row 27 in eta bin 6, every saturated field in bin 15
    event = find(et, eg_table=table, tau_table=table)
    assert event.eg_list[0] == Candidate(27, 40, 16383, 1, 1, 27, 1523)
    assert event.tau_list[0] == Candidate(27, 40, 16383, 1, 1, 0, 1550)
    table[6][15] = 26
    event = find(et, eg_table=table, tau_table=table)
    assert event.eg_list[0].iso == 0 and event.tau_list[0].iso == 1
    table[6][15] = 0
    assert find(et, eg_table=table, tau_table=table).tau_list[0].iso == 1
    # saturated candidates lead the list whatever their ET before saturation
    et[50, 50] = 1022
    et[50, 51] = 1022
    event = find(et)
    assert listed(event.eg_list) == [(27, 40, 16383), (50, 50, 2044)]


def test_saturation_flags_taken_literally():
    # Conditioned towers are saturated exactly at 1,023, which a seed always
    # matches or beats, so only these hand-made flags reach the neighbour clauses.
    et = towers_of({(10, 10): 500, (10, 11): 400,
                    (10, 30): 500, (10, 31): 400, (11, 30): 300,
                    (10, 50): 500, (11, 51): 100})
    sat = np.zeros((N_ROWS, N_PHI), dtype=bool)
    sat[10, 11] = True      # largest edge neighbour
    sat[11, 30] = True      # edge neighbour, not the largest
    sat[11, 51] = True      # corner of the 3x3
    event = find(et, sat=sat)
    eg = {(c.row, c.phi): c for c in event.eg_candidates}
    tau = {(c.row, c.phi): c for c in event.tau_candidates}
    assert (eg[(10, 10)].sat, eg[(10, 10)].et, eg[(10, 10)].raw_et) == (1, 16383, 900)
    assert (eg[(10, 30)].sat, eg[(10, 30)].et) == (0, 900)
    assert (eg[(10, 50)].sat, eg[(10, 50)].et) == (0, 500)
    assert all(tau[key].sat and tau[key].et == 16383 for key in ((10, 10), (10, 30), (10, 50)))


# TAU ISOLATION ABOVE 16 BITS (DR12)
def _ring_event(ring_values):
    """Centre (30, 36) of 1,022 with its 8 neighbours at 100 and the rest of its 9x9 from ring_values."""
    et = blank()
    ring = [(r, p) for r in range(26, 35) for p in range(32, 41) if max(abs(r - 30), abs(p - 36)) > 1]
    assert len(ring) == 72
    for (r, p), value in zip(ring, ring_values):
        et[r, p] = value
    et[29:32, 35:38] = 100
    et[30, 36] = 1022
    return et


@pytest.mark.parametrize("ring_values, iso_sum", [
    ([1022] * 72, 73584),
    ([911] * 15 + [910] * 57, 65535),
    ([911] * 14 + [910] * 58, 65534),
])
def test_tau_isolation_past_16_bits(ring_values, iso_sum):
    et = _ring_event(ring_values)
    for threshold, iso in ((65533, 0), (65534, int(iso_sum <= 65534)), (65535, 1)):
        table = clusters.full_table()
        table[7][15] = threshold        # row 30 in eta bin 7, tau ET 1,822 in bin 15
        event = find(et, tau_table=table)
        centre = slot_of(event, "tau", 30, 36)
        assert centre == Candidate(30, 36, 1822, 0, iso, iso_sum, 1822), threshold
    # e/gamma of the same centre with the 1,022 ring: 5x5 of 1,022 + 8 x 100 + 16 x 1,022
    if ring_values[0] == 1022:
        assert slot_of(find(et), "eg", 30, 36) == Candidate(30, 36, 1122, 0, 1, 17052, 1122)


# COUNTS AND LISTS (DR13)
def test_36_seeds_in_a_row():
    et = blank()
    for s in range(36):
        et[40, 2 * s] = 10 + s % 3
    et[5, 33] = 12
    event = find(et)
    assert [(c.row, c.phi, c.et) for c in event.eg_slots[40]] == [(40, 2 * s, 10 + s % 3) for s in range(36)]
    # phi 2 (ET 11) has 10 and 12 two phi away in its 5x5
    assert event.eg_slots[40][1] == Candidate(40, 2, 11, 0, 1, 22, 11)
    assert all(event.tau_slots[40][s].phi == 2 * s for s in range(36))
    twelves = [(5, 33, 12)] + [(40, 4 + 6 * k, 12) for k in range(11)]
    assert listed(event.eg_list) == twelves and listed(event.tau_list) == twelves
    assert (event.eg_found, event.tau_found) == (37, 37)

    em = np.ones((N_ROWS, N_PHI), dtype=bool)
    em[40, 0] = False
    event = find(et, em=em, eg_seed=11, tau_seed=12)
    assert (event.eg_found, event.tau_found) == (25, 13)
    assert listed(event.eg_list) == twelves and listed(event.tau_list) == twelves
    event = find(et, em=em)
    assert (event.eg_found, event.tau_found) == (36, 37)


def test_most_seeds_an_event_can_hold():
    # Seeds are never 8-neighbours, so at most one sits in every 2x2 block of
    # the central rows: 28 x 36 = 1,008 candidates, below the saturation of the
    # found count at 1,023. The seeds of the forward rows are not counted.
    et = blank()
    et[0::2, 0::2] = 5
    event = find(et)
    assert clusters.seeds(et).sum() == 32 * 36
    assert (event.eg_found, event.tau_found) == (1008, 1008)
    assert listed(event.eg_list) == [(ROW_CENTRAL_FIRST, 2 * k, 5) for k in range(12)]


def test_list_padding_and_words():
    event = find(towers_of({(7, 4): 7}))
    assert listed(event.eg_list) == [(7, 4, 7)]
    assert event.eg_list[1:] == [None] * 11
    assert clusters.candidate_word(None) == 0
    assert clusters.candidate_word(Candidate(55, 71, 16383, 1, 1)) == 0xF7C73FFF
    assert clusters.candidate_word(Candidate(3, 4, 7, 0, 1)) == 0x83840007
    assert clusters.candidate_word(Candidate(0, 0, 1, 0, 0)) == 0x80000001
    c = Candidate(54, 69, 9207, 1, 0)
    assert clusters.candidate_from_word(clusters.candidate_word(c)) == c
    assert clusters.slot_word(c) == (1 << 23) | (1 << 22) | (69 << 14) | 9207
    assert clusters.clus_word(c) == (1 << 29) | (1 << 28) | (54 << 21) | (69 << 14) | 9207
    assert clusters.slot_from_word(clusters.slot_word(c), 54) == c
    assert clusters.clus_from_word(clusters.clus_word(c)) == c


def test_packers_mirror_package():
    from vytb import svpack
    pkg = svpack.package()
    slot_t, clus_t = pkg["clus_slot_t"], pkg["clus_t"]
    assert (slot_t.width, clus_t.width) == (clusters.SLOT_W, clusters.CLUS_W)
    c = Candidate(54, 69, 9207, 1, 0)
    fields = {"valid": 1, "sat": 1, "iso": 0, "phi": 69, "et": 9207}
    assert slot_t.pack(fields) == clusters.slot_word(c)
    assert clus_t.pack(dict(fields, row=54)) == clusters.clus_word(c)
    slots = [None] * 36
    slots[7] = c
    slots[35] = Candidate(54, 70, 3, 0, 1)
    row = pkg["clus_row_t"].pack([clusters.slot_word(x) for x in slots])
    assert row == clusters.slot_row_value(slots)
    assert clusters.slot_row_from_value(row, 54) == slots
    entries = [c, Candidate(0, 1, 2, 0, 1)] + [None] * 10
    value = pkg["clus_list_t"].pack([clusters.clus_word(x) for x in entries])
    assert value == clusters.list_value(entries)
    assert clusters.list_from_value(value) == entries


# ELECTROMAGNETIC BIT (DR14)
def _em_row(had_frac_max, fg_veto):
    raw = blank()
    cases = [(2, 0), (3, 0), (4, 0), (3, 1), (0, 1), (7, 1), (7, 0)]   # (fraction, fine grain)
    for phi, (had, fine) in enumerate(cases):
        raw[5, phi] = frames.make_tower(50, had, fine)
    raw[5, 10] = frames.make_tower(0, 3, 0)                       # live tower of ET 0
    raw[5, 11] = frames.make_tower(0, 2, 0, sat=True)            # saturated
    raw[5, 12] = frames.make_tower(50, 0, 0, bad_parity=True)    # parity error
    raw[5, 13] = frames.make_tower(50, 0, 0)                      # manual mask
    raw[5, 14] = frames.make_tower(50, 0, 0)                      # lane 7 not good
    raw[5, 16] = frames.make_tower(50, 0, 0)                      # auto mask, hot towers on
    manual = np.zeros((N_ROWS, N_PHI), dtype=bool)
    manual[5, 13] = True
    auto = np.zeros((N_ROWS, N_PHI), dtype=bool)
    auto[5, 16] = True
    verdicts = [towers.GOOD] * 36
    verdicts[7] = towers.CRC
    cond = towers.condition(raw, verdicts, manual, auto, True, [256] * N_ROWS, 0,
                            eg_had_frac_max=had_frac_max, eg_fg_veto=fg_veto)
    return [int(b) for b in cond.em[5, :17]]


def test_em_bit():
    zeroed = [0, 0, 0, 0, 0]       # phi 12 to 16
    # phi 0 to 6 as in _em_row, 7 to 9 zero words, 10 ET 0, 11 saturated
    assert _em_row(3, 0) == [1, 1, 0, 1, 1, 0, 0, 1, 1, 1, 1, 1] + zeroed
    assert _em_row(3, 1) == [1, 1, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1] + zeroed
    assert _em_row(7, 0) == [1] * 12 + zeroed
    assert _em_row(7, 1) == [1, 1, 1, 0, 0, 0, 1, 1, 1, 1, 1, 1] + zeroed
    assert _em_row(0, 0) == [0, 0, 0, 0, 1, 0, 0, 1, 1, 1, 0, 0] + zeroed
    # the default arguments are the reset values (7 and 0)
    raw = blank()
    raw[0, 0] = frames.make_tower(9, 7, 1)
    cond = towers.condition(raw, [0] * 36, np.zeros((N_ROWS, N_PHI), bool), np.zeros((N_ROWS, N_PHI), bool),
                            False, [256] * N_ROWS, 0)
    assert cond.em.all()
    s = Settings()
    s.eg_had_frac_max, s.eg_fg_veto = 6, 1
    cond = towers.condition_settings(raw, [0] * 36, np.zeros((N_ROWS, N_PHI), bool),
                                     np.zeros((N_ROWS, N_PHI), bool), s)
    assert not cond.em[0, 0] and cond.em[0, 1]


def test_em_bit_selects_e_gamma_seeds():
    raw = blank()
    raw[30, 30] = frames.make_tower(60, 5, 0)
    raw[30, 31] = frames.make_tower(20, 0, 0)
    raw[40, 40] = frames.make_tower(60, 0, 1)
    raw[40, 41] = frames.make_tower(20, 7, 1)
    none = np.zeros((N_ROWS, N_PHI), bool)
    for had_max, veto, eg_seeds in ((7, 0, [(30, 30, 80), (40, 40, 80)]), (4, 0, [(40, 40, 80)]),
                                    (7, 1, [(30, 30, 80)]), (5, 0, [(30, 30, 80), (40, 40, 80)]),
                                    (4, 1, [])):
        cond = towers.condition(raw, [0] * 36, none, none, False, [256] * N_ROWS, 0,
                                eg_had_frac_max=had_max, eg_fg_veto=veto)
        event = find(cond.et, cond.sat, cond.em)
        assert listed(event.eg_list) == eg_seeds, (had_max, veto)
        assert listed(event.tau_list) == [(30, 30, 80), (40, 40, 80)]


# RANDOM EVENTS AGAINST A LOOP VERSION
def candidates_scalar(et, sat, em, eg_seed, tau_seed, eg_table, tau_table):
    def value(r, p):
        return int(et[r][p % N_PHI]) if 0 <= r < N_ROWS else 0

    def flag(r, p):
        return bool(sat[r][p % N_PHI]) if 0 <= r < N_ROWS else False

    eg, tau = {}, {}
    for c in range(N_ROWS):
        for p in range(N_PHI):
            e = value(c, p)
            seed = True
            for dr, dp in ((-1, -1), (-1, 0), (-1, 1), (0, -1)):
                if 0 <= c + dr < N_ROWS:
                    seed &= e > value(c + dr, p + dp)
            for dr, dp in ((0, 1), (1, -1), (1, 0), (1, 1)):
                if 0 <= c + dr < N_ROWS:
                    seed &= e >= value(c + dr, p + dp)
            if not seed or not ROW_CENTRAL_FIRST <= c <= ROW_CENTRAL_LAST:
                continue
            edges = [(c - 1, p), (c + 1, p), (c, p - 1), (c, p + 1)]
            top = max(value(r, q) for r, q in edges)
            eg_raw = e + top
            eg_sat = flag(c, p) or any(flag(r, q) and value(r, q) == top for r, q in edges)
            box5 = sum(value(c + dr, p + dp) for dr in range(-2, 3) for dp in range(-2, 3))
            box3 = sum(value(c + dr, p + dp) for dr in range(-1, 2) for dp in range(-1, 2))
            box9 = sum(value(c + dr, p + dp) for dr in range(-4, 5) for dp in range(-4, 5))
            tau_sat = any(flag(c + dr, p + dp) for dr in range(-1, 2) for dp in range(-1, 2))
            for out, chosen, raw, saturated, iso_sum, table in (
                    (eg, e >= eg_seed and em[c][p], eg_raw, eg_sat, box5 - eg_raw, eg_table),
                    (tau, e >= tau_seed, box3, tau_sat, box9 - box3, tau_table)):
                if chosen:
                    field = 16383 if saturated else raw
                    limit = table[CALIB_BIN[c]][iso_et_bin(field)]
                    out[(c, p)] = (field, int(saturated), int(limit == 65535 or iso_sum <= limit), iso_sum)
    return eg, tau


def test_random_events_against_loops():
    rng = np.random.default_rng(5)
    none = np.zeros((N_ROWS, N_PHI), bool)
    for occupancy, et_max, sat_rate in ((0.05, 1023, 0.02), (0.5, 60, 0.0), (1.0, 1023, 0.01), (1.0, 4, 0.0)):
        raw = frames.random_towers(rng, occupancy=occupancy, et_max=et_max, sat_rate=sat_rate)
        cond = towers.condition(raw, [0] * 36, none, none, False, [256] * N_ROWS, 0,
                                eg_had_frac_max=4, eg_fg_veto=1)
        eg_table = rng.integers(0, 1 << 16, size=(16, 16))
        tau_table = rng.integers(0, 1 << 16, size=(16, 16))
        tau_table[rng.random((16, 16)) < 0.2] = 65535
        eg_seed, tau_seed = int(rng.integers(0, 20)), int(rng.integers(0, 20))
        event = clusters.find_candidates(cond.et, cond.sat, cond.em, CALIB_BIN, eg_seed, tau_seed,
                                         eg_table, tau_table)
        eg, tau = candidates_scalar(cond.et, cond.sat, cond.em, eg_seed, tau_seed, eg_table, tau_table)
        for got, want, found, entries in ((event.eg_candidates, eg, event.eg_found, event.eg_list),
                                          (event.tau_candidates, tau, event.tau_found, event.tau_list)):
            assert {(c.row, c.phi): (c.et, c.sat, c.iso, c.iso_sum) for c in got} == want
            assert found == min(len(want), 1023)
            order = sorted(want, key=lambda rp: (-want[rp][0], rp[0], rp[1]))[:12]
            assert [(c.row, c.phi) for c in entries if c is not None] == order


# ISOLATION TABLES, MENU, RECORD
def test_iso_tables_reset_and_writes():
    tables = clusters.IsoTables()
    assert (tables.table == 65535).all() and tables.table.shape == (2, 16, 16)
    tables.write_word(clusters.iso_table_addr(clusters.TAU, 15, 3), 0xABCD1234)
    assert tables.tau[15][3] == 0x1234 and tables.eg[15][3] == 65535
    assert tables.read_word(0x1F3) == 0x1234
    tables.set(clusters.EG, 2, 9, 0)
    assert tables.eg[2][9] == 0
    assert clusters.iso_window_addr(clusters.EG, 0, 0) == 0x5000
    assert clusters.iso_window_addr(clusters.EG, 15, 15) == 0x53FC
    assert clusters.iso_window_addr(clusters.TAU, 1, 2) == 0x5400 + 64 + 8
    tables.reset()
    assert (tables.table == 65535).all()


def test_menu_candidate_conditions_and_terms():
    s = Settings()
    eg = [Candidate(10, 5, 16383, 1, 1), Candidate(3, 7, 500, 0, 0), Candidate(40, 9, 200, 0, 1)] + [None] * 9
    conds = [(0, 0, 55, 0), (500, 0, 55, 0), (501, 0, 55, 0), (0, 0, 55, 1),
             (0, 4, 39, 0), (0, 3, 3, 0), (200, 11, 55, 1), (16383, 0, 55, 0)]
    for k, (et, lo, hi, iso) in enumerate(conds):
        c = s.eg_cond[k]
        c.et, c.eta_min, c.eta_max, c.iso = et, lo, hi, iso
    assert cond_counts(eg, s.eg_cond) == [3, 2, 1, 2, 1, 1, 1, 1]
    assert cond_counts([None] * 12, s.tau_cond) == [0] * 8

    items = s.item
    items[0].use_eg, items[0].eg_sel, items[0].eg_min = 1, 1, 2            # 2 >= 2
    items[1].use_eg, items[1].eg_sel, items[1].eg_min = 1, 2, 2            # 1 < 2
    items[2].use_tau, items[2].tau_sel, items[2].tau_min = 1, 0, 1         # no tau
    items[3].use_tau, items[3].tau_sel, items[3].tau_min = 1, 0, 0         # 0 >= 0
    items[4].use_eg, items[4].eg_sel, items[4].eg_min = 1, 0, 3
    items[4].use_jet, items[4].jet_sel, items[4].jet_min = 1, 0, 1         # no jet
    items[6].use_eg, items[6].eg_sel, items[6].eg_min = 1, 7, 1
    items[6].use_tau, items[6].tau_sel, items[6].tau_min = 1, 0, 0
    items[7].use_eg, items[7].eg_sel, items[7].eg_min = 1, 0, 4            # 3 < 4
    items[8].use_veto, items[8].veto_mask = 1, 0                           # 1.0 terms stay
    result = Menu().event([EMPTY] * 12, Sums(), Masses(), 0, s, eg_list=eg, tau_list=[None] * 12)
    assert result.true == (1 << 0) | (1 << 3) | (1 << 6) | (1 << 8)
    assert result.eg_counts == [3, 2, 1, 2, 1, 1, 1, 1]
    # without lists every candidate count is zero
    result = Menu().event([EMPTY] * 12, Sums(), Masses(), 0, s)
    assert result.true == (1 << 3) | (1 << 8)


def test_backend_finds_candidates_from_conditioned_towers():
    raw = blank()
    raw[20, 30] = frames.make_tower(40)
    raw[20, 31] = frames.make_tower(10)
    raw[22, 32] = frames.make_tower(3, 7, 1)
    none = np.zeros((N_ROWS, N_PHI), bool)
    s = Settings()
    s.eg_had_frac_max, s.eg_fg_veto = 6, 1
    s.eg_cond[2].iso = 1
    s.item[5].use_eg, s.item[5].eg_sel, s.item[5].eg_min = 1, 2, 1
    s.item[6].use_tau, s.item[6].tau_sel, s.item[6].tau_min = 1, 0, 2
    s.cost_base = 0
    for b in s.bucket:
        b.depth = 1
    cond = towers.condition_settings(raw, [0] * 36, none, none, s)
    front = EventFront(bcid=100, event_num=2, quality_flags=cond.quality_flags, quality_lanes=0,
                       zs_count=cond.zs_count, candidates=[], cond=cond)
    back = Backend()
    out = back.event(front, s, busy=False)
    # (22, 32) is a seed of 3 whose em bit the veto clears: tau only
    eg_word = (1 << 31) | (20 << 24) | (1 << 23) | (30 << 16) | 50
    assert out.record()[47] == eg_word
    assert out.record()[53] == eg_word | (((1 << 31) | (22 << 24) | (1 << 23) | (32 << 16) | 3) << 32)
    assert out.record()[0] & 0xFFFFF == (1 << 10) | 2
    assert out.fired == (1 << 5) | (1 << 6)
    # e/gamma ET 50 (bin 7) at row 20 (eta bin 5), isolation sum 3, table entry 2
    back.iso.write_word(clusters.iso_table_addr(clusters.EG, 5, 7), 2)
    out = back.event(front, s, busy=False)
    assert out.record()[47] == eg_word & ~(1 << 23)
    assert out.fired == 1 << 6 and out.eg_counts[2] == 0
    back.reset()
    assert back.event(front, s, busy=False).record()[47] == eg_word
    # without conditioned towers there are no candidates
    bare = EventFront(bcid=100, event_num=2, quality_flags=0, quality_lanes=0, zs_count=0)
    assert back.event(bare, s, busy=False).record()[47:] == [0] * 13
