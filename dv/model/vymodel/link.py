from dataclasses import dataclass, field
from numbers import Integral

from vymodel.frames import (BCID_STEP, FRAME_WORDS, HEADER_MARKER, N_LANES, N_PHI, N_ROWS,
                            ORBIT_DEFAULT, TRAILER_WORD, frame_crc, header_fields)
from vymodel.regs import live_values
from vymodel.towers import CRC, DISABLED, GOOD, HEADER, LATE, LENGTH, OVERFLOW

# EVENT TIMEBASE
# Phase 0 is the header of the lanes that won the lock. A lane sends its header
# from JITTER_MAX before to SKEW_MAX after its nominal one, and the lock cannot
# tell where in that span it saw the headers, so a lane is on time from
# LOCK_SPAN clocks before phase 0 to LOCK_SPAN after it.
EVENT_CLKS = 81
SKEW_MAX = 4                                    # lane header after its nominal one
JITTER_MAX = 2                                  # lane header before its nominal one
LOCK_SPAN = JITTER_MAX + SKEW_MAX               # 6
LATER_MAX = EVENT_CLKS // 2                     # 40, the reach of a later candidate
ON_TIME_EARLY = LOCK_SPAN
ON_TIME_LATE = LOCK_SPAN
RX_DELAY = 2
PERIOD_LEAD = 4                                 # period start before phase 0
FIFO_DEPTH = 16
FIFO_ROWS_MAX = 13                              # rows a lane can hold, same-clock pop counted
PHASE_TRAILER = TRAILER_WORD                    # 65
PHASE_ROW0_DUE = 1 + ON_TIME_LATE + RX_DELAY    # 9
PHASE_VERDICT = 74
PHASE_RELEASE = 75
PHASE_LAST_RELEASE = PHASE_RELEASE + N_ROWS - 1  # 138
PHASE_RHO = 82
PHASE_DECISION = 181
LATENCY_AT_LOCK = PHASE_DECISION - PHASE_TRAILER  # 116, from the trailer at the lock
# L is taken from the nominal trailer, which lies from phase 65 - SKEW_MAX to
# 65 + JITTER_MAX wherever in its span the lock saw the headers.
LATENCY_L_MIN = LATENCY_AT_LOCK - JITTER_MAX     # 114
LATENCY_L_MAX = LATENCY_AT_LOCK + SKEW_MAX       # 120
WINDOW_A = 81
WINDOW_B = 162
RECORD_END = 324
START_MIN = 405                                 # q of the first period start, at the earliest

# Only what reaches the lane input by phase 71 counts: the header, a length error
# and the trailer alike.
COMPLETE_BY = PHASE_TRAILER + ON_TIME_LATE      # 71


class Ambiguous(Exception):
    """The stimulus falls where the specification leaves the verdict open."""


@dataclass
class RxFrame:
    lane: int
    header_clock: int
    header: int
    words: list = field(default_factory=list)       # data of words 0 to 65 as taken
    clocks: list = field(default_factory=list)      # their clocks
    end_clock: int = None         # clock of the word that ended the frame
    length_error: bool = False
    marker_error: bool = False
    complete: bool = False        # ended on word 65 with tlast

    @property
    def crc_ok(self):
        return self.complete and frame_crc(self.words[:FRAME_WORDS - 1]) == self.words[-1]

    def row_clock(self, row):
        index = 1 + row
        return self.clocks[index] if index < len(self.clocks) and index < FRAME_WORDS - 1 else None


def parse_lane(lane, beats):
    """Split the beats (clock, data, last) taken on one lane into receiver frames.

    A frame with a wrong marker is still counted for its length. After a word
    65 without tlast the receiver discards up to the next tlast.
    """
    frames = []
    state = "header"
    frame = None
    for clock, data, last in beats:
        if state == "header":
            frame = RxFrame(lane=lane, header_clock=clock, header=data, words=[data], clocks=[clock])
            frame.marker_error = (data >> 24) != HEADER_MARKER
            frames.append(frame)
            if last:
                frame.length_error = True
                frame.end_clock = clock
            else:
                state = "body"
        elif state == "body":
            index = len(frame.words)
            frame.words.append(data)
            frame.clocks.append(clock)
            if index < FRAME_WORDS - 1:
                if last:
                    frame.length_error = True
                    frame.end_clock = clock
                    state = "header"
            elif last:
                frame.complete = True
                frame.end_clock = clock
                state = "header"
            else:
                frame.length_error = True
                frame.end_clock = clock
                state = "discard"
        elif last:
            state = "header"
    return frames


def parse_lanes(beats_per_lane):
    return [parse_lane(lane, beats) for lane, beats in enumerate(beats_per_lane)]


def header_ok(frame, bcid, slot):
    h = header_fields(frame.header)
    return (h["marker"] == HEADER_MARKER and h["lane"] == frame.lane and h["slot"] == slot
            and h["bcid"] == bcid)


def frame_valid_for_lock(frame, slot):
    h = header_fields(frame.header)
    return (frame.complete and not frame.length_error and frame.crc_ok
            and h["marker"] == HEADER_MARKER and h["lane"] == frame.lane and h["slot"] == slot)


def _by_deadline(clock, phase0):
    return clock is not None and clock - phase0 <= COMPLETE_BY


def event_frame(frames, phase0):
    """The first frame with its header from phase -6 on, up to phase -6 of the next event."""
    for frame in frames:
        if phase0 - ON_TIME_EARLY <= frame.header_clock <= phase0 + EVENT_CLKS - ON_TIME_EARLY - 1:
            return frame
    return None


def fifo_rows_held(frame, phase0):
    """Most rows held at a push of the frame, counting the row pushed and a row
    popped in the same clock. Row j leaves at phase 9 + j."""
    first_pop = phase0 + PHASE_ROW0_DUE
    most = 0
    for row in range(N_ROWS):
        clock = frame.row_clock(row)
        if clock is None:
            break
        push = clock + RX_DELAY
        popped = min(max(push - first_pop, 0), row)
        most = max(most, row - popped + 1)
    return most


def fifo_overflow(frame, phase0):
    """True when a row push would find the 16-word skew FIFO full.

    A push in the clock of a pop is not an overflow, so the rows held at the
    push of row r are those below r not yet popped by then.
    """
    first_pop = phase0 + PHASE_ROW0_DUE
    for row in range(N_ROWS):
        clock = frame.row_clock(row)
        if clock is None:
            break
        push = clock + RX_DELAY
        popped = min(max(push - first_pop + 1, 0), row)
        if row - popped >= FIFO_DEPTH:
            return True
    return False


def lane_verdict(frames, phase0, bcid, slot, enabled):
    """Verdict of one lane for the event with phase 0 at clock phase0."""
    if not enabled:
        return DISABLED
    frame = event_frame(frames, phase0)
    if frame is None:
        return LATE
    if not _by_deadline(frame.header_clock, phase0):
        return LATE
    ended = _by_deadline(frame.end_clock, phase0)
    if frame.length_error and ended:
        return LENGTH
    if not header_ok(frame, bcid, slot):
        return HEADER
    if frame.complete and not frame.crc_ok and ended:
        return CRC
    if fifo_overflow(frame, phase0):
        return OVERFLOW
    for row in range(N_ROWS):
        clock = frame.row_clock(row)
        if clock is None or clock + RX_DELAY > phase0 + PHASE_ROW0_DUE + row:
            return LATE
    return GOOD if ended and frame.complete else LATE


def event_verdicts(lane_frames, phase0, bcid, slot, enable_mask):
    return [lane_verdict(lane_frames[lane], phase0, bcid, slot, bool(enable_mask >> lane & 1))
            for lane in range(N_LANES)]


def event_towers(lane_frames, phase0, verdicts):
    """Raw tower words (64, 72) of the event as released, zero for lanes not good."""
    import numpy as np
    towers = np.zeros((N_ROWS, N_PHI), dtype=np.uint16)
    for lane, frames in enumerate(lane_frames):
        if verdicts[lane] != GOOD:
            continue
        frame = event_frame(frames, phase0)
        for row in range(N_ROWS):
            word = frame.words[1 + row]
            towers[row, 2 * lane] = word & 0xFFFF
            towers[row, 2 * lane + 1] = word >> 16
    return towers


# LOCK
# An enable write that completes by q = 321 counts for the search, one from
# q = 324 on does not, and one in between may do either.
ENABLE_SURE = 321
ENABLE_TAKEN = 323
ALL_LANES = (1 << N_LANES) - 1


class Register:
    """A live register: its value before the run and every write with the clock
    it completed in, which is also the first clock with the new value."""

    def __init__(self, initial, writes=()):
        self.initial = initial
        self.writes = list(writes)

    def log(self, done, value):
        self.writes.append((done, value))

    def at(self, clock):
        value = self.initial
        for done, new in self.writes:
            if done <= clock:
                value = new
        return value

    def for_event(self, phase0):
        """Values an event may take at its phase 74."""
        return live_values(self.writes, phase0, self.initial)

    def quiet(self, clock, margin):
        """True when no write completes within margin clocks of clock."""
        return all(abs(done - clock) > margin for done, _ in self.writes)


def value_at(register, clock):
    """A constant, a Register or a function of the clock, read at clock."""
    if isinstance(register, Integral):
        return register
    if hasattr(register, "at"):
        return register.at(clock)
    return register(clock)


@dataclass
class LockRecord:
    lane: int
    window: int   # 0 for A, 1 for B
    h: int
    b: int


@dataclass
class Lock:
    locked: bool
    q0: int                 # clock at which q was 0
    h: int = 0              # q mod 81 of every period start
    b: int = 0
    count: int = 0
    first_event: int = None  # clock of phase 0 of the first event, PERIOD_LEAD after its period start
    first_bcid: int = 0
    orbit: int = ORBIT_DEFAULT   # taken at q = 0
    lanes: int = None            # lanes taking part, enabled at q = 323

    @property
    def first_period(self):
        """Clock of the period start of the first event."""
        return None if self.first_event is None else self.first_event - PERIOD_LEAD

    @property
    def locked_rise(self):
        """First clock with locked high, phase -3 of the first event."""
        return None if self.first_event is None else self.first_period + 1

    def bcid_at(self, phase0, orbit=None):
        """Expected crossing ID of the event with phase 0 at clock phase0."""
        q = phase0 - PERIOD_LEAD - self.q0
        assert q % EVENT_CLKS == self.h
        return (self.b + BCID_STEP * (q // EVENT_CLKS)) % (self.orbit if orbit is None else orbit)


def lock_record(lane, window, q, bcid, orbit):
    """Record of a header at search count q: h is q mod 81 at the lane's period start."""
    start = q - PERIOD_LEAD
    return LockRecord(lane, window, start % EVENT_CLKS, (bcid - BCID_STEP * (start // EVENT_CLKS)) % orbit)


def search_records(lane_frames, q0, slot, orbit=ORBIT_DEFAULT):
    """Valid records of every lane, enabled or not, for a search from q0.

    The slot of a header is compared with SLOT two clocks after the header
    reaches the lane input, when the receiver reports it, and b is taken
    modulo ORBIT as it was at q = 0.
    """
    orbit = value_at(orbit, q0)
    records = []
    for lane in range(N_LANES):
        for window, start in ((0, WINDOW_A), (1, WINDOW_B)):
            for frame in lane_frames[lane]:
                q = frame.header_clock - q0
                if start <= q < start + EVENT_CLKS:
                    ended = frame.end_clock is not None and frame.end_clock - q0 < RECORD_END
                    if ended and frame_valid_for_lock(frame, value_at(slot, frame.header_clock + RX_DELAY)):
                        records.append(lock_record(lane, window, q, header_fields(frame.header)["bcid"], orbit))
                    break
    return records


def lock_records(lane_frames, q0, slot, enable_mask, orbit=ORBIT_DEFAULT):
    """Valid records of the lanes taking part in a search from q0."""
    taking = value_at(enable_mask, q0 + ENABLE_TAKEN)
    return [rec for rec in search_records(lane_frames, q0, slot, orbit) if taking >> rec.lane & 1]


def clocks_after(rec, ref, orbit):
    """Clocks from record ref to record rec (0 to 80) when rec has the b of ref's block or,
    past the end of that block, of the block before; None for another numbering."""
    expect_b = (ref.b - BCID_STEP * (rec.h < ref.h)) % orbit
    return (rec.h - ref.h) % EVENT_CLKS if rec.b == expect_b else None


def candidate_count(cand, records, orbit):
    """Lanes with at least one record from the candidate's header to LOCK_SPAN clocks later."""
    lanes = set()
    for rec in records:
        d = clocks_after(rec, cand, orbit)
        if d is not None and d <= LOCK_SPAN:
            lanes.add(rec.lane)
    return len(lanes)


def is_later(later, earlier, orbit):
    """True when record later lies 1 to LATER_MAX clocks after record earlier."""
    d = clocks_after(later, earlier, orbit)
    return d is not None and 1 <= d <= LATER_MAX


def predict_lock(lane_frames, q0, slot, enable_mask, orbit=ORBIT_DEFAULT):
    """One search that started with q = 0 at clock q0.

    slot, enable_mask and orbit are each a constant, a Register or a function of
    the clock. SLOT is read at every header, the enables at q = 323 and ORBIT
    at q = 0.
    """
    orbit = value_at(orbit, q0)
    taking = value_at(enable_mask, q0 + ENABLE_TAKEN) & ALL_LANES
    n_enabled = bin(taking).count("1")
    if n_enabled == 0:
        # First period start at q = 405 with crossing ID 0
        b = (-BCID_STEP * (START_MIN // EVENT_CLKS)) % orbit
        return Lock(True, q0, START_MIN % EVENT_CLKS, b, 0, q0 + START_MIN + PERIOD_LEAD, 0, orbit, taking)
    records = lock_records(lane_frames, q0, slot, taking, orbit)
    most = 0
    best = None
    for cand in records:
        count = candidate_count(cand, records, orbit)
        most = max(most, count)
        if 2 * count > n_enabled and (best is None or is_later(cand, best[1], orbit)):
            best = (count, cand)
    if best is None:
        return Lock(False, q0, count=most, orbit=orbit, lanes=taking)
    count, win = best
    start = START_MIN + (win.h - START_MIN) % EVENT_CLKS
    lock = Lock(True, q0, win.h, win.b, count, q0 + start + PERIOD_LEAD, orbit=orbit, lanes=taking)
    lock.first_bcid = lock.bcid_at(lock.first_event)
    return lock


def enable_readings(enable_mask, q0):
    """The enables a search from q0 may take: a write that completes at q = 322
    or 323 may count or not."""
    if isinstance(enable_mask, Integral):
        return [enable_mask]
    return sorted({value_at(enable_mask, q0 + q) for q in range(ENABLE_SURE, ENABLE_TAKEN + 1)})


def search_outcomes(lane_frames, q0, slot, enable_mask, orbit=ORBIT_DEFAULT):
    """Every result the specification allows for a search from q0, one per
    reading of the enables."""
    return [predict_lock(lane_frames, q0, slot, mask, orbit) for mask in enable_readings(enable_mask, q0)]
