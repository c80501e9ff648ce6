import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import frames, link, towers  # noqa: E402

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
    assert lock.first_period == Q0 + 405 and lock.first_event == Q0 + 409 and lock.first_bcid == 0
    assert lock.bcid_at(lock.first_event + 2 * 81) == 18
    back = link.predict_lock(two_groups, Q0, SLOT, link.Register(0, [(Q0 + 300, ALL)]))
    assert key(back) == key(link.predict_lock(two_groups, Q0, SLOT, ALL))


def test_records_in_scan_order(two_groups):
    records = link.search_records(two_groups, Q0, SLOT)
    assert [(rec.lane, rec.window) for rec in records] == [(lane, w) for lane in range(N_LANES) for w in (0, 1)]
    odd = link.lock_records(two_groups, Q0, SLOT, bits(range(1, N_LANES, 2)))
    assert [(rec.lane, rec.window) for rec in odd] == [(lane, w) for lane in range(1, N_LANES, 2) for w in (0, 1)]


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
    takes 1,000 and its crossing IDs wrap there. Skews 2 to 4 hold 21 lanes, so the lock falls on
    the skew-2 headers of slot 9."""
    lane_frames = lane_beats(12, lambda k, lane: (930 + 9 * k) % 1000, lambda k, lane: SLOT)
    orbit = link.Register(3564, [(Q0 + 50, 1000)])
    first = link.predict_lock(lane_frames, Q0, SLOT, ALL, orbit)
    assert first.orbit == 3564 and first.first_bcid == 975
    restart = Q0 + link.RECORD_END
    again = link.predict_lock(lane_frames, restart, SLOT, ALL, orbit)
    assert again.locked and again.orbit == 1000 and again.first_event == BASE + 9 * 81 + 2
    assert again.first_bcid == 11
    assert link.predict_lock(lane_frames, restart, SLOT, ALL, 3564).first_bcid == 1011


# PLACEMENT OF PHASE 0
def test_record_of_a_header():
    """A header at q has h = (q - 4) mod 81, and one in the first 4 clocks of an 81-clock
    block takes its b from the block before."""
    for q, h, b in ((85, 0, 491), (88, 3, 491), (84, 80, 500), (81, 77, 500), (161, 76, 491), (162, 77, 491)):
        assert link.lock_record(0, 0, q, 500, 3564) == link.LockRecord(0, 0, h, b)
    assert link.lock_record(0, 1, 163, 4, 3564) == link.LockRecord(0, 1, 78, 3564 - 5)


@pytest.mark.parametrize("offset", range(0, 81, 4))
def test_first_event_on_a_winner_header(offset):
    """Lanes at skews 0 to 4 and the search started offset clocks before a header of skew 0.
    Skew 0 holds 8 lanes and skews 1 to 4 hold 7 each, so the candidates of skews 0, 1 and 2
    count 36, 28 and 21 lanes and the latest majority is skew 2. The first period start is at q
    405 to 485, phase 0 4 clocks later on a skew-2 header, and the expected crossing ID is the
    one that header carries."""
    lane_frames = lane_beats(10, lambda k, lane: (BCID0 + 9 * k) % 3564, lambda k, lane: SLOT)
    q0 = BASE + 81 - offset
    lock = link.predict_lock(lane_frames, q0, SLOT, ALL)
    assert lock.locked and lock.count == 21 and (lock.first_event - BASE) % 81 == 2
    assert 405 <= lock.first_period - q0 <= 485 and (lock.first_period - q0) % 81 == lock.h
    assert lock.first_event == lock.first_period + link.PERIOD_LEAD and 409 <= lock.first_event - q0 <= 489
    assert lock.locked_rise == lock.first_event - 3
    header = next(f for f in lane_frames[2] if f.header_clock == lock.first_event)
    assert lock.first_bcid == frames.header_fields(header.header)["bcid"]
    for k in range(3):
        assert lock.bcid_at(lock.first_event + 81 * k) == (lock.first_bcid + 9 * k) % 3564


def test_headers_straddle_an_81_block():
    """The headers fall from q mod 81 = 1 to 7, so h runs from 78 over 80 to 3 and the
    later records take b of the next block. Skew 0 holds 6 lanes and skews 1 to 6 hold 5 each,
    so the candidates of skews 0 to 3 count 36, 30, 25 and 20 lanes and skew 3 at h = 0, with b
    9 below that of h = 78, is the latest majority. Its header of slot 5 at q = 409 puts the
    first period start at q = 405, the earliest allowed."""
    lane_frames = lane_beats(10, lambda k, lane: (BCID0 + 9 * k) % 3564, lambda k, lane: SLOT,
                             lambda lane: lane % 7)
    q0 = BASE - 1
    records = link.lock_records(lane_frames, q0, SLOT, ALL)
    assert {rec.h for rec in records} == {78, 79, 80, 0, 1, 2, 3}
    lock = link.predict_lock(lane_frames, q0, SLOT, ALL)
    assert lock.locked and lock.count == 20 and lock.h == 0 and lock.b == BCID0
    assert lock.first_period - q0 == 405 and lock.first_event == BASE + 5 * 81 + 3
    assert lock.first_bcid == BCID0 + 45


# CASES OF A LOCK OUTSIDE THE NOMINAL HEADERS
# T(n) = BASE + 81 n is the nominal header of slot n. The search from Q0 puts
# phase 0 of the first event on slot 5, with LOCKED high from phase -3. A lane
# that follows LOCKED moves from slot 5 or, reading it later, from slot 6.
CASE_SLOTS = 12
FIRST_SLOT = 5
CASE_LANES = (0, 1, 17, 34, 35)


@pytest.fixture(scope="module")
def case_raws():
    rng = np.random.default_rng(7)
    return [frames.random_towers(rng) for _ in range(CASE_SLOTS)]


def case_frames(raws, start_of, crc_bad=lambda n, lane: False, slot_sent=lambda n, lane: n, orbit=3564):
    """Lane frames with frame n of a lane at start_of(n, lane), back to back, carrying the
    crossing ID of slot slot_sent(n, lane)."""
    beats = [[] for _ in range(N_LANES)]
    for n in range(CASE_SLOTS):
        for lane in range(N_LANES):
            words = frames.make_frame(raws[n], lane, (BCID0 + 9 * slot_sent(n, lane)) % orbit, SLOT)
            if crc_bad(n, lane):
                words[-1] ^= 1 << 13
            start = start_of(n, lane)
            beats[lane] += [(start + i, word, i == len(words) - 1) for i, word in enumerate(words)]
    return link.parse_lanes(beats)


def case_events(lane_frames, lock, raws, enable=ALL, orbit=3564):
    """Verdicts of the events from slot 5 on, each checked for its crossing ID and towers."""
    out = {}
    for n in range(FIRST_SLOT, CASE_SLOTS - 1):
        phase0 = lock.first_event + 81 * (n - FIRST_SLOT)
        bcid = (lock.first_bcid + 9 * (n - FIRST_SLOT)) % orbit
        assert bcid == (BCID0 + 9 * n) % orbit
        mask = enable
        if isinstance(enable, link.Register):
            taken = enable.for_event(phase0)
            assert len(taken) == 1
            mask = taken.pop()
        verdicts = link.event_verdicts(lane_frames, phase0, bcid, SLOT, mask)
        released = link.event_towers(lane_frames, phase0, verdicts)
        for lane in range(N_LANES):
            columns = slice(2 * lane, 2 * lane + 2)
            want = raws[n][:, columns] if verdicts[lane] == towers.GOOD else 0
            assert (released[:, columns] == want).all(), f"slot {n} lane {lane}"
        out[n] = verdicts
    return out


def bad_lanes(verdicts):
    return {lane: verdict for lane, verdict in enumerate(verdicts) if verdict != towers.GOOD}


def nominal_trailer(n):
    """Clock of the trailer of a clean frame sent at the nominal header of slot n."""
    return BASE + 81 * n + frames.FRAME_WORDS - 1


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
def test_case_jitter_during_search(case_raws, moved):
    """Every lane 2 clocks early until LOCKED, then lane l at its static skew l mod 5. Phase 0
    stays on the early headers and every lane is good in every event."""
    def start_of(n, lane):
        return BASE + 81 * n + (-2 if n < moved else lane % 5)
    lane_frames = case_frames(case_raws, start_of)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION == BASE + 81 * FIRST_SLOT - 2 + 181
    # the nominal header is 2 clocks after phase 0, so L from the nominal trailer is 114
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == link.LATENCY_L_MIN == 114


@pytest.mark.parametrize("absent", CASE_LANES)
def test_case_lane_disabled_during_search(case_raws, absent):
    """Lane `absent` 4 clocks ahead of the other 35 and disabled until LOCKED reads 1. The lock
    falls on the 35 lanes and the lane is good from the first event after its enable."""
    def start_of(n, lane):
        return BASE + 81 * n + (0 if lane == absent else 4)
    lane_frames = case_frames(case_raws, start_of)
    enable = link.Register(ALL & ~(1 << absent))
    lock = link.predict_lock(lane_frames, Q0, SLOT, enable)
    assert lock.locked and lock.count == N_LANES - 1 and lock.lanes == enable.initial
    assert lock.first_event == BASE + 81 * FIRST_SLOT + 4 and lock.first_bcid == BCID0 + 45
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == link.LATENCY_L_MAX == 120
    # LOCKED rises at phase -3 and the enable write completes by phase 7
    enable.log(lock.first_event + 7, ALL)
    for n, verdicts in case_events(lane_frames, lock, case_raws, enable).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
@pytest.mark.parametrize("absent", CASE_LANES)
def test_case_lane_bad_crc_during_search(case_raws, absent, moved):
    """Lane `absent` 4 clocks ahead of the other 35 with a flipped CRC bit until LOCKED reads
    1. It is good from its first clean frame."""
    def start_of(n, lane):
        return BASE + 81 * n + (0 if lane == absent else 4)
    lane_frames = case_frames(case_raws, start_of, lambda n, lane: lane == absent and n < moved)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES - 1
    assert lock.first_event == BASE + 81 * FIRST_SLOT + 4 and lock.first_bcid == BCID0 + 45
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == link.LATENCY_L_MAX == 120
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == ({} if n >= moved else {absent: towers.CRC}), f"slot {n}"


# ON-TIME LIMITS AROUND THE LOCK
@pytest.mark.parametrize("offset, verdict", [
    (-7, towers.LATE), (-6, towers.GOOD), (-4, towers.GOOD), (6, towers.GOOD), (7, towers.LATE)])
def test_header_limits_around_the_lock(case_raws, offset, verdict):
    """Every lane at its nominal header through the search. From slot 5 on, lane 7 sends offset
    clocks from it: good from phase -6 to 6, late outside."""
    def start_of(n, lane):
        return BASE + 81 * n + (offset if lane == 7 and n >= FIRST_SLOT else 0)
    lane_frames = case_frames(case_raws, start_of)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES and lock.first_event == BASE + 81 * FIRST_SLOT
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == link.LATENCY_AT_LOCK == 116
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == ({} if verdict == towers.GOOD else {7: verdict}), f"slot {n}"


def test_lanes_over_seven_clocks_lock_inside_the_spans(case_raws):
    """Lane l at l mod 7 - 2 clocks from its nominal header, the whole lane budget. Offset -2
    holds 6 lanes and -1 to 4 hold 5 each, so the candidates of -2 to 1 count 36, 30, 25 and 20
    lanes and the latest majority is offset 1. Every lane is then within 3 clocks of phase 0
    and good, and L from the nominal trailer is 117."""
    lane_frames = case_frames(case_raws, lambda n, lane: BASE + 81 * n + lane % 7 - 2)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == 20
    assert lock.first_event == BASE + 81 * FIRST_SLOT + 1 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 117


def test_lanes_over_eight_clocks():
    """Lane l at l mod 8 clocks. Offsets 0 to 3 hold 5 lanes and 4 to 7 hold 4 each, so the
    candidates of 0 to 3 count 32, 31, 26 and 21 lanes and the latest majority is offset 3.
    Every lane is then within 4 clocks of phase 0 and good, also the four at 7 that the
    earliest header does not count."""
    raws = [np.zeros((frames.N_ROWS, frames.N_PHI), dtype=np.uint16)] * CASE_SLOTS
    lane_frames = case_frames(raws, lambda n, lane: BASE + 81 * n + lane % 8)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == 21 and lock.first_event == BASE + 81 * FIRST_SLOT + 3
    for n, verdicts in case_events(lane_frames, lock, raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"


# A LANE OUTSIDE ITS SPAN DURING THE SEARCH
# Lanes 1 to 35 keep to the jitter limit, 2 clocks before the nominal header. Lane 0 sends
# `early` clocks before it until slot `moved`. From then on lane l sends after(l) clocks from
# its nominal header, at the jitter limit unless given.
def out_of_span_frames(raws, early, moved, after=lambda lane: -link.JITTER_MAX):
    def start_of(n, lane):
        if n >= moved:
            return BASE + 81 * n + after(lane)
        return BASE + 81 * n + (-early if lane == 0 else -link.JITTER_MAX)
    return case_frames(raws, start_of)


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
def test_out_of_span_early_lane_does_not_win(case_raws, moved):
    """Lane 0 at 8 clocks before nominal during the search and lane l at l mod 5 from slot
    `moved`. Lane 0's header counts all 36 lanes and the other 35 headers count 35, both a
    majority, and the later of the two wins: phase 0 at the jitter limit and L = 114. Lane 0
    in slot 5 at phase -6 is still on time, so every lane is good in every event."""
    lane_frames = out_of_span_frames(case_raws, 8, moved, lambda lane: lane % 5)
    records = link.lock_records(lane_frames, Q0, SLOT, ALL)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES - 1
    assert {rec.lane for rec in records if rec.h == lock.h} == set(range(1, N_LANES))
    assert link.candidate_count(records[0], records, lock.orbit) == N_LANES
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
def test_lane_nine_early_does_not_win(case_raws, moved):
    """Lane 0 at 9 clocks before nominal during the search: its header counts lane 0 alone, so
    the lock falls on the other 35 lanes at the jitter limit and L stays at 114. From slot
    `moved` lane l sends at l mod 7 - 2, from phase 0 to 6, and is good. Lane 0 is late in
    slot 5 while it is still 7 clocks before phase 0."""
    lane_frames = out_of_span_frames(case_raws, 9, moved, lambda lane: lane % 7 - 2)
    records = link.lock_records(lane_frames, Q0, SLOT, ALL)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES - 1
    assert 0 not in {rec.lane for rec in records if rec.h == lock.h}
    assert link.candidate_count(records[0], records, lock.orbit) == 1
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == ({0: towers.LATE} if n < moved else {}), f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


# THE LATEST MAJORITY
def test_later_candidate():
    """1 to 40 clocks later, with the same b or, past the end of the block, b 9 lower."""
    def rec(h, b):
        return link.LockRecord(0, 0, h, b)
    assert link.is_later(rec(76, 500), rec(36, 500), 3564)
    assert not link.is_later(rec(77, 500), rec(36, 500), 3564)
    assert link.is_later(rec(35, 491), rec(76, 500), 3564)
    assert not link.is_later(rec(36, 491), rec(76, 500), 3564)
    # ORBIT 9 gives every b the same value, so only the reach orders two records
    assert link.is_later(rec(20, 5), rec(14, 5), 9)
    assert not link.is_later(rec(14, 5), rec(20, 5), 9)
    assert link.is_later(rec(40, 500), rec(36, 500), 3564)
    assert not link.is_later(rec(36, 500), rec(40, 500), 3564)
    assert not link.is_later(rec(36, 500), rec(36, 500), 3564)
    assert link.is_later(rec(1, 491), rec(78, 500), 3564)
    assert not link.is_later(rec(78, 500), rec(1, 491), 3564)
    assert not link.is_later(rec(1, 500), rec(78, 500), 3564)
    assert link.is_later(rec(2, 3560), rec(79, 5), 3564)
    assert link.is_later(rec(2, 995), rec(79, 4), 1000)
    assert not link.is_later(rec(2, 3560), rec(79, 5), 1000)


def moved_frames(raws, during, after, moved, slot_sent=lambda n, lane: n, orbit=3564):
    """Lane l at during(l) clocks from its nominal header until slot moved, at after(l) from
    then on."""
    def start_of(n, lane):
        return BASE + 81 * n + (during(lane) if n < moved else after(lane))
    return case_frames(raws, start_of, slot_sent=slot_sent, orbit=orbit)


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
@pytest.mark.parametrize("lane_x", (0, 17, 35))
@pytest.mark.parametrize("early", range(1, 7))
def test_early_lane_outside_its_span(case_raws, early, lane_x, moved):
    """Lanes other than X at the jitter limit and X `early` clocks before it during the search,
    then lane l at l mod 5. X's header counts all 36 lanes, the headers of the others count 35,
    and the later of these two majorities wins wherever X falls in the scan. Phase 0 is at the
    jitter limit and L = 114. Every lane is within phase -6 to 6 in every event, X in slot 5 at
    phase -early included, so every lane is good."""
    lane_frames = moved_frames(case_raws, lambda lane: -2 - early * (lane == lane_x), lambda lane: lane % 5, moved)
    records = link.lock_records(lane_frames, Q0, SLOT, ALL)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES - 1
    x_records = [rec for rec in records if rec.lane == lane_x]
    assert x_records and all(link.candidate_count(rec, records, lock.orbit) == N_LANES for rec in x_records)
    assert lane_x not in {rec.lane for rec in records if rec.h == lock.h}
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
@pytest.mark.parametrize("lane_x", (0, 17, 35))
@pytest.mark.parametrize("late", range(1, 7))
def test_late_lane_outside_its_span(case_raws, late, lane_x, moved):
    """Lanes other than X 4 clocks after nominal and X `late` clocks after them during the
    search, then lane l at l mod 7 - 2. The headers of the others count all 36 lanes, X's header
    counts X alone, so phase 0 is 4 clocks after nominal and L = 120. Every lane is within phase
    -6 to 6 in every event, X in slot 5 at phase `late` included, so every lane is good."""
    lane_frames = moved_frames(case_raws, lambda lane: 4 + late * (lane == lane_x), lambda lane: lane % 7 - 2,
                               moved)
    records = link.lock_records(lane_frames, Q0, SLOT, ALL)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES
    x_records = [rec for rec in records if rec.lane == lane_x]
    assert x_records and all(link.candidate_count(rec, records, lock.orbit) == 1 for rec in x_records)
    assert lock.first_event == BASE + 81 * FIRST_SLOT + 4 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 120


@pytest.mark.parametrize("lane_x", (0, 35))
@pytest.mark.parametrize("early", (1, 4, 6))
def test_early_lane_across_an_81_block(case_raws, early, lane_x):
    """The search starts 6 clocks before a nominal header, so the headers of the lanes other
    than X at the jitter limit have h = 0 and X, `early` clocks before them, h = 81 - early with
    b 9 higher. X's header counts 36 lanes and the others' 35, and the others' is the later by
    the b - 9 rule although its h is lower. Phase 0 at the jitter limit of slot 5, at the
    earliest first period start q = 405, and L = 114."""
    q0 = BASE - 6
    lane_frames = moved_frames(case_raws, lambda lane: -2 - early * (lane == lane_x), lambda lane: lane % 5,
                               FIRST_SLOT + 1)
    records = link.lock_records(lane_frames, q0, SLOT, ALL)
    assert {(rec.h, rec.b) for rec in records if rec.lane != lane_x} == {(0, BCID0)}
    assert {(rec.h, rec.b) for rec in records if rec.lane == lane_x} == {(81 - early, BCID0 + 9)}
    lock = link.predict_lock(lane_frames, q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES - 1 and lock.h == 0 and lock.b == BCID0
    assert lock.first_period - q0 == 405
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


@pytest.mark.parametrize("moved", (FIRST_SLOT, FIRST_SLOT + 1))
@pytest.mark.parametrize("lane_x", (0, 35))
@pytest.mark.parametrize("early", (1, 6))
def test_early_lane_with_wrong_crossing_id(case_raws, early, lane_x, moved):
    """X `early` clocks before the jitter limit during the search, carrying the crossing ID of
    the next slot. Its records are valid, but no other record has its b, so its header counts X
    alone and the lock falls on the other 35 lanes. X in slot 5 before it moves is on time and
    gets the header verdict, and every lane is good otherwise."""
    lane_frames = moved_frames(case_raws, lambda lane: -2 - early * (lane == lane_x), lambda lane: lane % 5, moved,
                               lambda n, lane: n + (lane == lane_x and n < moved))
    records = link.lock_records(lane_frames, Q0, SLOT, ALL)
    x_records = [rec for rec in records if rec.lane == lane_x]
    assert len(x_records) == 2 and all(link.candidate_count(rec, records, 3564) == 1 for rec in x_records)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == N_LANES - 1
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == ({lane_x: towers.HEADER} if n < moved else {}), f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


@pytest.mark.parametrize("lane_x", (0, 35))
@pytest.mark.parametrize("early", (1, 3, 6))
def test_early_lane_at_orbit_nine(case_raws, early, lane_x):
    """ORBIT 9, so every record has the same b and only the reach of 1 to 40 clocks orders the
    candidates. X `early` clocks before the jitter limit during the search and the others at
    it, then lane l at l mod 5: the later majority, the 35 lanes at the jitter limit, wins
    wherever X falls in the scan, L = 114 and every lane is good."""
    lane_frames = moved_frames(case_raws, lambda lane: -2 - early * (lane == lane_x), lambda lane: lane % 5,
                               FIRST_SLOT, orbit=9)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL, orbit=9)
    assert lock.locked and lock.count == N_LANES - 1
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == (BCID0 + 45) % 9
    for n, verdicts in case_events(lane_frames, lock, case_raws, orbit=9).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


@pytest.mark.parametrize("early", (1, 6))
def test_numbering_step_between_windows(case_raws, early):
    """Every lane sends the crossing ID of the next slot from slot 2 (window B) on, lane 0 has a
    bad CRC in window A and lane 35 is `early` clocks before the others at the jitter limit.
    Lane 0's window B record wins first in the scan. Lane 35's window A record lies 81 - early
    clocks after it in the numbering of window A, beyond the reach of 40, so it is not later.
    The lock falls on the jitter limit with the numbering of window B, and every lane is good
    at skew lane mod 5 afterwards."""
    def start_of(n, lane):
        return BASE + 81 * n + (-2 - early * (lane == 35) if n < FIRST_SLOT else lane % 5)
    lane_frames = case_frames(case_raws, start_of, lambda n, lane: lane == 0 and n == 1,
                              lambda n, lane: n + (n >= 2))
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.first_event == BASE + 81 * FIRST_SLOT - 2
    assert lock.first_bcid == (BCID0 + 9 * (FIRST_SLOT + 1)) % 3564
    for n in range(FIRST_SLOT, CASE_SLOTS - 1):
        phase0 = lock.first_event + 81 * (n - FIRST_SLOT)
        verdicts = link.event_verdicts(lane_frames, phase0, (BCID0 + 9 * (n + 1)) % 3564, SLOT, ALL)
        assert bad_lanes(verdicts) == {}, f"slot {n}"


def test_majority_short_by_a_wrong_crossing_id(case_raws):
    """19 lanes at the jitter limit, one of them with the crossing ID of three slots on, and 17
    lanes 38 clocks after nominal. The earliest of the 19 headers counts 18 of 36 and the late
    headers 17, so no candidate holds a majority and the search fails with count 18."""
    late = set(range(19, N_LANES))
    lane_frames = moved_frames(case_raws, lambda lane: 38 if lane in late else -2, lambda lane: lane % 5,
                               FIRST_SLOT + 1, lambda n, lane: n + 3 * (lane == 0))
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert not lock.locked and lock.count == 18


# GROUPS AT THE MAJORITY
# Odd lanes in one group and even lanes in the other, lane 35 moved between them.
ODD_LANES = set(range(1, N_LANES, 2))


def split_lanes(lanes, offset, rest_offset):
    return lambda lane: offset if lane in lanes else rest_offset


@pytest.mark.parametrize("late_lanes, count, offset", [
    (set(range(0, N_LANES, 2)) | {35}, 19, 4),
    (set(range(0, N_LANES, 2)), N_LANES, -2),
])
def test_groups_inside_the_spans(case_raws, late_lanes, count, offset):
    """One group at the jitter limit and the other 4 clocks after nominal during the search,
    then lane l at l mod 7 - 2. The early header counts all 36 lanes. With 19 lanes late their
    header holds a majority and wins, phase 0 4 clocks after nominal and L = 120. With 18 it
    holds none and the early header wins, L = 114. Every lane is good."""
    lane_frames = moved_frames(case_raws, split_lanes(late_lanes, 4, -2), lambda lane: lane % 7 - 2, FIRST_SLOT + 1)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == count
    assert lock.first_event == BASE + 81 * FIRST_SLOT + offset and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 116 + offset


def test_groups_apart_19_to_17(case_raws):
    """17 odd lanes 9 clocks before nominal and the other 19 at the jitter limit during the
    search, then lane l at l mod 5. The groups are 7 clocks apart, so each header counts its own
    group: 17 is no majority and 19 is. Phase 0 at the jitter limit and L = 114. The 17 lanes
    are late in slot 5, 7 clocks before phase 0, and good from slot 6."""
    early_lanes = ODD_LANES - {35}
    lane_frames = moved_frames(case_raws, split_lanes(early_lanes, -9, -2), lambda lane: lane % 5, FIRST_SLOT + 1)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert lock.locked and lock.count == 19
    assert lock.first_event == BASE + 81 * FIRST_SLOT - 2 and lock.first_bcid == BCID0 + 45
    for n, verdicts in case_events(lane_frames, lock, case_raws).items():
        assert bad_lanes(verdicts) == ({lane: towers.LATE for lane in early_lanes} if n == FIRST_SLOT else {}), \
            f"slot {n}"
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 114


def test_groups_apart_18_to_18(case_raws):
    """The 18 odd lanes 9 clocks before nominal and the 18 even lanes at the jitter limit: each
    header counts 18 of 36, no majority, and the search fails with count 18."""
    lane_frames = moved_frames(case_raws, split_lanes(ODD_LANES, -9, -2), lambda lane: lane % 5, FIRST_SLOT + 1)
    lock = link.predict_lock(lane_frames, Q0, SLOT, ALL)
    assert not lock.locked and lock.count == 18 and lock.lanes == ALL


@pytest.mark.parametrize("disabled, count, offset", [
    (0, 18, 4),
    (1, N_LANES - 1, -2),
])
def test_disabled_lane_moves_the_majority(case_raws, disabled, count, offset):
    """18 even lanes at the jitter limit and 18 odd lanes 4 clocks after nominal during the
    search, with one lane disabled until LOCKED reads 1, then lane l at l mod 7 - 2. 35 lanes
    take part, so 18 is a majority. With an even lane off the late header holds 18 and wins, L =
    120. With an odd lane off it holds 17, and the early header with 35 wins, L = 114. The
    disabled lane is good from the first event after its enable, as is every other lane."""
    lane_frames = moved_frames(case_raws, split_lanes(ODD_LANES, 4, -2), lambda lane: lane % 7 - 2, FIRST_SLOT + 1)
    enable = link.Register(ALL & ~(1 << disabled))
    lock = link.predict_lock(lane_frames, Q0, SLOT, enable)
    assert lock.locked and lock.count == count and lock.lanes == enable.initial
    assert lock.first_event == BASE + 81 * FIRST_SLOT + offset and lock.first_bcid == BCID0 + 45
    assert lock.first_event + link.PHASE_DECISION - nominal_trailer(FIRST_SLOT) == 116 + offset
    # LOCKED rises at phase -3 and the enable write completes by phase 7
    enable.log(lock.first_event + 7, ALL)
    for n, verdicts in case_events(lane_frames, lock, case_raws, enable).items():
        assert bad_lanes(verdicts) == {}, f"slot {n}"
    both_off = link.predict_lock(lane_frames, Q0, SLOT, ALL & ~0b11)
    assert both_off.locked and both_off.count == N_LANES - 2
    assert both_off.first_event == BASE + 81 * FIRST_SLOT - 2


# SKEW FIFO
@pytest.mark.parametrize("offset", range(-6, 7))
def test_skew_fifo_bound(offset):
    """An on-time frame sent back to back holds at most 13 rows, the most at phase -6."""
    raw = np.zeros((frames.N_ROWS, frames.N_PHI), dtype=np.uint16)
    words = frames.make_frame(raw, 0, BCID0, SLOT)
    frame = link.parse_lane(0, [(BASE + offset + i, w, i == 65) for i, w in enumerate(words)])[0]
    held = link.fifo_rows_held(frame, BASE)
    assert held <= link.FIFO_ROWS_MAX == 13 and not link.fifo_overflow(frame, BASE)
    assert (held == 13) == (offset == -6)
    assert link.lane_verdict([frame], BASE, BCID0, SLOT, True) == towers.GOOD


# PACKAGE CONSTANTS
def test_timebase_matches_package(tmp_path):
    """The model and the RTL package must give the same timebase."""
    from test_register_map import PackageMap
    package = PackageMap(tmp_path)
    model = {
        "EVENT_CLKS": link.EVENT_CLKS, "SKEW_MAX": link.SKEW_MAX, "JITTER_MAX": link.JITTER_MAX,
        "LOCK_SPAN": link.LOCK_SPAN, "ON_TIME_EARLY": link.ON_TIME_EARLY, "ON_TIME_LATE": link.ON_TIME_LATE,
        "PERIOD_LEAD": link.PERIOD_LEAD, "RX_DELAY": link.RX_DELAY, "SKEW_FIFO_DEPTH": link.FIFO_DEPTH,
        "FRAME_WORDS": frames.FRAME_WORDS, "PHASE_TRAILER": link.PHASE_TRAILER,
        "PHASE_ROW0_DUE": link.PHASE_ROW0_DUE, "PHASE_VERDICT": link.PHASE_VERDICT,
        "PHASE_RELEASE": link.PHASE_RELEASE, "PHASE_RHO": link.PHASE_RHO,
        "PHASE_DECISION": link.PHASE_DECISION, "LATENCY_L_MIN": link.LATENCY_L_MIN,
        "LATENCY_L_MAX": link.LATENCY_L_MAX,
        "LOCK_WINDOW_A": link.WINDOW_A, "LOCK_WINDOW_B": link.WINDOW_B, "LOCK_RECORD_END": link.RECORD_END,
        "LOCK_START_MIN": link.START_MIN, "BCID_STEP": frames.BCID_STEP, "ORBIT_DEFAULT": frames.ORBIT_DEFAULT,
    }
    assert {name: package[name] for name in model} == model
