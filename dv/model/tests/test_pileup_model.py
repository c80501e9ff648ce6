import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import clusters, frames, jets, record, rho, towers  # noqa: E402
from vymodel.backend import Backend  # noqa: E402
from vymodel.front import event_front, event_rho  # noqa: E402
from vymodel.geometry import N_LANES, N_PHI, N_ROWS  # noqa: E402
from vymodel.mass import Masses  # noqa: E402
from vymodel.settings import Settings  # noqa: E402
from vymodel.sort import EMPTY  # noqa: E402
from vymodel.sums import Sums  # noqa: E402
from vymodel.types import EventFront  # noqa: E402

GOOD = [towers.GOOD] * N_LANES
NONE = np.zeros((N_ROWS, N_PHI), dtype=bool)
RHO_15 = 15 << 12
AREA_MAX = 0xFFFF


def blank():
    return np.zeros((N_ROWS, N_PHI), dtype=np.int64)


# TERMS
def test_term_limits():
    assert rho.rho_term(RHO_15, AREA_MAX) == 15359
    assert rho.rho_term(1 << 12, 81 << 6) == 81
    assert rho.rho_term(0, AREA_MAX) == 0 and rho.rho_term(RHO_15, 0) == 0
    assert list(jets.row_terms(1 << 12, [64, 128]).ravel()) == [1, 2]


# JETS
def test_reset_mode_is_the_donut_whatever_rho():
    rng = np.random.default_rng(4)
    et = rng.integers(0, 40, size=(N_ROWS, N_PHI))
    plain = jets.find_jets(et, np.zeros_like(et), 5)
    s = Settings()
    s.seed_threshold = 5
    s.rho_jet_area = [0x1440] * N_ROWS
    for value in (0, 1, RHO_15):
        found = jets.find_jets_settings(et, np.zeros_like(et), s, value)
        assert found.candidates == plain.candidates
        assert (found.raw_et == plain.raw_et).all()


def test_rho_mode_replaces_the_donut_per_row():
    et = blank()
    et[10, 20] = 30
    et[10, 25] = 40     # in the right strip of (10, 20), not in its window
    et[40, 50] = 30
    s = Settings()
    s.pu_mode = 1
    s.rho_jet_area[10] = 29 << 6
    s.rho_jet_area[40] = 30 << 6
    found = jets.find_jets_settings(et, np.zeros_like(et), s, 1 << 12)
    assert found.pileup[10, 0] == 29 and found.pileup[40, 0] == 30
    got = {(c.row, c.phi): c.et for c in found.candidates}
    assert got == {(10, 20): 1, (10, 25): 11}


def test_term_equal_to_sum_gives_no_jet():
    et = blank()
    et[30, 30] = 100
    s = Settings()
    s.pu_mode = 1
    for area, expect in ((99 << 6, [1]), (100 << 6, []), (101 << 6, [])):
        s.rho_jet_area[30] = area
        assert [c.et for c in jets.find_jets_settings(et, np.zeros_like(et), s, 1 << 12).candidates] == expect


def test_rho_mode_keeps_window_saturation():
    et = blank()
    et[30, 30] = 1023
    s = Settings()
    s.pu_mode = 1
    s.rho_jet_area[30] = 0x1440
    found = jets.find_jets_settings(et, et == 1023, s, 2 << 12)
    assert [(c.et, c.sat) for c in found.candidates] == [(1023 - 162, True)]


# ISOLATION
def test_isolation_rule():
    assert clusters.isolated(10 ** 6, 0xFFFF, 0)
    assert not clusters.isolated(0xFFFF, 0xFFFE, 0)
    assert clusters.isolated(0xFFFF, 0xFFFE, 1)
    assert not clusters.isolated(0xFFFF + 15359, 0xFFFE, 15358)
    assert clusters.isolated(0xFFFF + 15359, 0xFFFE, 15359 + 1)


def test_isolation_term_per_row_and_kind():
    et = blank()
    et[20, 10] = 50
    et[20, 12] = 20     # in the e/gamma 5x5 and the tau 9x9
    table = np.full((16, 16), 19, dtype=np.int64)
    s = Settings()
    found = clusters.find_candidates_settings(et, et == 1023, np.ones_like(et, dtype=bool), s, table, table, 1 << 12)
    eg = {(c.row, c.phi): c for c in found.eg_candidates}
    tau = {(c.row, c.phi): c for c in found.tau_candidates}
    assert eg[(20, 10)].iso_sum == 20 and not eg[(20, 10)].iso
    assert tau[(20, 10)].iso_sum == 20 and not tau[(20, 10)].iso
    s.rho_eg_area[20] = 1 << 6
    found = clusters.find_candidates_settings(et, et == 1023, np.ones_like(et, dtype=bool), s, table, table, 1 << 12)
    assert found.eg_slots[20][5].iso and not found.tau_slots[20][5].iso
    s.rho_tau_area[20] = 1 << 6
    s.rho_eg_area[20] = 0
    found = clusters.find_candidates_settings(et, et == 1023, np.ones_like(et, dtype=bool), s, table, table, 1 << 12)
    assert not found.eg_slots[20][5].iso and found.tau_slots[20][5].iso


def test_reset_areas_match_version_1_3():
    rng = np.random.default_rng(8)
    et = rng.integers(0, 1024, size=(N_ROWS, N_PHI))
    table = rng.integers(0, 1 << 16, size=(16, 16))
    s = Settings()
    old = clusters.find_candidates(et, et == 1023, et % 3 == 0, s.calib_bin, 0, 0, table, table)
    for value in (0, RHO_15):
        new = clusters.find_candidates_settings(et, et == 1023, et % 3 == 0, s, table, table, value)
        assert new.eg_candidates == old.eg_candidates and new.tau_candidates == old.tau_candidates


# FRONT AND RECORD
def _raw(rng):
    return frames.random_towers(rng, occupancy=0.6, et_max=20, sat_rate=0.01, parity_rate=0.01)


def test_front_carries_rho_of_its_bank():
    rng = np.random.default_rng(5)
    raw = _raw(rng)
    verdicts = list(GOOD)
    verdicts[3] = towers.LATE
    s = Settings()
    front, _ = event_front(raw, verdicts, NONE, NONE, s, 1, 2)
    assert (front.rho, front.good) == (0, 35)
    s.rho_cap = 15
    front, _ = event_front(raw, verdicts, NONE, NONE, s, 1, 2)
    _, expect, good = rho.rho_estimate([[int(w) for w in row] for row in raw], verdicts, 15)
    assert (front.rho, front.good) == (expect, 35) and expect > 0
    assert event_rho(raw, [towers.DISABLED] * N_LANES, s) == (0, 0)


def test_front_at_reset_matches_version_1_3():
    rng = np.random.default_rng(6)
    for _ in range(3):
        raw = _raw(rng)
        s = Settings()
        s.seed_threshold = 3
        cond = towers.condition_settings(raw, GOOD, NONE, NONE, s)
        old = jets.find_jets(cond.et, cond.sat, 3)
        front, _ = event_front(raw, GOOD, NONE, NONE, s, 1, 2)
        assert front.candidates == old.candidates


def test_record_word_9():
    w = record.record_words(1, 2, False, False, 0, 0, [EMPTY] * 12, Sums(mht_y=-1), Masses(), 0, 0, 0,
                            rho=0xF000, good=36)
    assert (w[0] >> 20) & 0xF == 4
    assert w[9] == ((1 << 21) - 1) | (0xF000 << 32) | (36 << 48)
    w = record.record_words(1, 2, False, False, 0, 0, [EMPTY] * 12, Sums(), Masses(), 0, 0, 0)
    assert w[9] == 0


def test_backend_uses_front_rho():
    et = blank()
    et[20, 10] = 50
    et[20, 12] = 20
    cond = towers.CondEvent(et=et, sat=et == 1023, zs_count=0, parity_errors=0, saturated=0, quality_flags=0,
                            quality_lanes=0, em=np.ones_like(et, dtype=bool))
    s = Settings()
    s.rho_eg_area[20] = 1 << 6
    back = Backend()
    back.iso.table[clusters.EG] = 19
    results = []
    for value in (0, 1 << 12):
        front = EventFront(bcid=1, event_num=2, quality_flags=0, quality_lanes=0, zs_count=0, cond=cond,
                           rho=value, good=36)
        out = back.decide(front, [EMPTY] * 12, s, 0)
        results.append(out.clusters.eg_slots[20][5].iso)
        assert out.record()[9] >> 32 == value | (36 << 16)
    assert results == [0, 1]


def test_random_rho_term_bounds():
    r = random.Random(2)
    for _ in range(200):
        value, area = r.randrange(RHO_15 + 1), r.randrange(AREA_MAX + 1)
        assert rho.rho_term(value, area) == (value * area) // (1 << 18) <= 15359
