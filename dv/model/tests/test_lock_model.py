import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import frames, link  # noqa: E402

N_LANES = frames.N_LANES
ALL = (1 << N_LANES) - 1
BASE = 2000
Q0 = BASE - 40          # a header of event k at skew s reaches the lane at q = 81k + 40 + s
BCID0 = 500
SLOT = 2
FIRST = set(range(20))                  # crossing IDs as sent
SECOND = set(range(20, N_LANES))        # one event ahead
SECOND_MASK = sum(1 << lane for lane in SECOND)


def lane_beats(events, bcid_of, slot_of, skew_of=lambda lane: lane % (link.SKEW_MAX + 1)):
    raw = np.zeros((frames.N_ROWS, frames.N_PHI), dtype=np.int64)
    beats = [[] for _ in range(N_LANES)]
    for k in range(events):
        for lane in range(N_LANES):
            words = frames.make_frame(raw, lane, bcid_of(k, lane), slot_of(k, lane))
            start = BASE + 81 * k + skew_of(lane)
            beats[lane] += [(start + i, word, i == len(words) - 1) for i, word in enumerate(words)]
    return link.parse_lanes(beats)


@pytest.fixture(scope="module")
def two_groups():
    """Lanes 0 to 19 send the crossing IDs of the events, lanes 20 to 35 those one event ahead."""
    return lane_beats(8, lambda k, lane: (BCID0 + 9 * k + 9 * (lane in SECOND)) % 3564, lambda k, lane: SLOT)


def bits(lanes):
    return sum(1 << lane for lane in lanes)


def key(lock):
    return (lock.locked, lock.first_event, lock.first_bcid)


# CONSTANT REGISTERS
def test_constant_register_gives_constant_result(two_groups):
    for enable in (ALL, SECOND_MASK, ALL & ~bits(range(6)), 0):
        plain = link.predict_lock(two_groups, Q0, SLOT, enable)
        for lock in (link.predict_lock(two_groups, Q0, link.Register(SLOT), link.Register(enable),
                                       link.Register(3564)),
                     link.predict_lock(two_groups, Q0, lambda clock: SLOT, lambda clock: enable)):
            assert (lock.locked, lock.h, lock.b, lock.count, lock.first_event, lock.first_bcid) == \
                (plain.locked, plain.h, plain.b, plain.count, plain.first_event, plain.first_bcid)
        assert [key(lock) for lock in link.search_outcomes(two_groups, Q0, SLOT, enable)] == [key(plain)]


def test_majority_of_the_groups(two_groups):
    first = link.predict_lock(two_groups, Q0, SLOT, ALL)
    assert first.locked and first.count == 20 and first.first_event == BASE + 5 * 81
    assert first.first_bcid == BCID0 + 45
    second = link.predict_lock(two_groups, Q0, SLOT, SECOND_MASK | bits(range(10)))
    assert second.locked and second.count == 16 and second.first_bcid == BCID0 + 54
    assert not link.predict_lock(two_groups, Q0, SLOT, ALL & ~bits(range(4))).locked


# ENABLES AT q = 323
def test_enable_off_at_322_or_325(two_groups):
    """Six lanes of the larger group off: at q = 325 the larger group keeps the lock, at q = 321
    the smaller one takes it, and at q = 322 either may."""
    off = ALL & ~bits(range(6))
    first = key(link.predict_lock(two_groups, Q0, SLOT, ALL))
    second = key(link.predict_lock(two_groups, Q0, SLOT, off))
    assert first != second and second[0]
    outcomes = {}
    for q in (321, 322, 323, 324, 325):
        enable = link.Register(ALL, [(Q0 + q, off)])
        exact = key(link.predict_lock(two_groups, Q0, SLOT, enable))
        assert exact == (second if q <= 323 else first), f"write at q = {q}"
        outcomes[q] = {key(lock) for lock in link.search_outcomes(two_groups, Q0, SLOT, enable)}
    assert outcomes[321] == {second}
    assert outcomes[322] == outcomes[323] == {first, second}
    assert outcomes[324] == outcomes[325] == {first}


def test_enable_off_early_fails_search(two_groups):
    """Four lanes of the larger group off at q = 250 leave 16 of 32 on each side: no majority."""
    enable = link.Register(ALL, [(Q0 + 250, ALL & ~bits(range(4)))])
    lock = link.predict_lock(two_groups, Q0, SLOT, enable)
    assert not lock.locked and lock.count == 16 and lock.lanes == ALL & ~bits(range(4))


def test_lane_disabled_at_header_counts(two_groups):
    """Lanes 0 to 9 are off at every header of the search and on from q = 290: their records
    count and move the lock to the larger group. From q = 330 on they do not."""
    start = SECOND_MASK | bits(range(10, 20))
    on_by_close = link.Register(start, [(Q0 + 290, ALL)])
    on_late = link.Register(start, [(Q0 + 330, ALL)])
    lock = link.predict_lock(two_groups, Q0, SLOT, on_by_close)
    assert lock.locked and lock.count == 20 and lock.first_bcid == BCID0 + 45 and lock.lanes == ALL
    assert {rec.lane for rec in link.lock_records(two_groups, Q0, SLOT, on_by_close)} == set(range(N_LANES))
    late = link.predict_lock(two_groups, Q0, SLOT, on_late)
    assert late.locked and late.count == 16 and late.first_bcid == BCID0 + 54


def test_no_lane_enabled_at_323(two_groups):
    lock = link.predict_lock(two_groups, Q0, SLOT, link.Register(ALL, [(Q0 + 300, 0)]))
    assert lock.locked and lock.count == 0 and lock.lanes == 0
    assert lock.first_event == Q0 + link.START_MIN and lock.first_bcid == 0
    back = link.predict_lock(two_groups, Q0, SLOT, link.Register(0, [(Q0 + 300, ALL)]))
    assert key(back) == key(link.predict_lock(two_groups, Q0, SLOT, ALL))


# SLOT AT EACH HEADER
def test_slot_between_windows():
    """Lanes 0 to 9 send slot 2, lanes 10 to 19 slot 7 and the rest slot 9. SLOT goes from 2 to 7
    between the headers of window A and B, so only window A of lanes 0 to 9 and window B of lanes
    10 to 19 are valid, which together are a majority and alone are not."""
    def slot_of(k, lane):
        return 2 if lane < 10 else 7 if lane < 20 else 9
    lane_frames = lane_beats(4, lambda k, lane: BCID0 + 9 * k, slot_of)
    slot = link.Register(2, [(Q0 + 170, 7)])
    records = link.lock_records(lane_frames, Q0, slot, ALL)
    assert {(rec.lane, rec.window) for rec in records} == \
        {(lane, 0) for lane in range(10)} | {(lane, 1) for lane in range(10, 20)}
    lock = link.predict_lock(lane_frames, Q0, slot, ALL)
    assert lock.locked and lock.count == 20 and lock.first_bcid == BCID0 + 45
    for constant in (2, 7):
        assert not link.predict_lock(lane_frames, Q0, constant, ALL).locked


def test_slot_at_the_header_clock():
    """A SLOT write that completes by two clocks after a header reaches the lane input applies to
    it, one a clock later does not."""
    lane_frames = lane_beats(4, lambda k, lane: BCID0 + 9 * k, lambda k, lane: 7 if k >= 2 else 2)
    header = next(f.header_clock for f in lane_frames[10] if f.header_clock - Q0 >= link.WINDOW_B)
    for done, valid in ((header, True), (header + link.RX_DELAY, True), (header + link.RX_DELAY + 1, False)):
        records = link.lock_records(lane_frames, Q0, link.Register(2, [(done, 7)]), ALL)
        assert ((10, 1) in {(rec.lane, rec.window) for rec in records}) == valid


# ORBIT AT q = 0
def test_orbit_taken_at_search_start():
    """ORBIT 1,000 written at q = 50 of a search: that search keeps 3,564, a restart at q = 324
    takes 1,000 and its crossing IDs wrap there."""
    lane_frames = lane_beats(12, lambda k, lane: (930 + 9 * k) % 1000, lambda k, lane: SLOT)
    orbit = link.Register(3564, [(Q0 + 50, 1000)])
    first = link.predict_lock(lane_frames, Q0, SLOT, ALL, orbit)
    assert first.orbit == 3564 and first.first_bcid == 975
    restart = Q0 + link.RECORD_END
    again = link.predict_lock(lane_frames, restart, SLOT, ALL, orbit)
    assert again.locked and again.orbit == 1000 and again.first_event == BASE + 9 * 81
    assert again.first_bcid == 11
    assert link.predict_lock(lane_frames, restart, SLOT, ALL, 3564).first_bcid == 1011
