import copy
import itertools
from dataclasses import dataclass, field

import numpy as np

from vymodel import link
from vymodel.backend import Backend
from vymodel.front import event_front
from vymodel.calib import CalibLut, et_bin
from vymodel.hotmon import HotMonitor
from vymodel.record import JET_WORD0, REC_WORDS
from vymodel.sort import Jet, jet_list
from vymodel.types import EventFront
from vytb.top import N_PHI, N_ROWS, PHASE_DECISION, RELEASE_ROW0, Expected

TOWER_COUNT_LAST = 170          # last phase at which the tower counters take an event
DROP_BIT = 1 << 27

# The testbench stamps an APB transfer with the clock in which it was issued and
# the clock of PREADY. Both are widened by one clock before the rule below is
# applied, so that a stamp one clock off never turns an allowed outcome into a
# failure.
MARGIN = 1

# RULE FOR TABLE WRITES THAT RACE EVENTS
# The specification (section Settings) and the interface note (sections Table
# windows and Concurrent requests) give:
#   * table writes are not banked and land between rows or between events, so
#     an event in flight (row 0 release to decision) may see the old or the new
#     content of the word written;
#   * writes land in APB order, and once a row sees a write every later row of
#     that event and every later event sees it too;
#   * an event whose release starts after the write's pready sees it, and an
#     event decided before the write started does not.
# So for one table the rows of the event stream, in stream order, see a
# non-decreasing number of its writes. For each event the model tries every
# first row at which each write in flight may land, which for the rows that use
# a written word is every non-decreasing assignment of a table state to those
# rows, and keeps the assignments whose record and decision match what the
# design gave.
#
# HOT_CLEAR is a pulse with its pready. The first event that starts its
# conditioning after the pulse writes zero to every count and mask bit, and is
# still conditioned with the old bits. Conditioning starts with the release of
# row 0 at the earliest, and no later than the phase that lets row 63 be
# conditioned by the last tower counting phase. The offset of that start within
# the event is one constant of the design, so the model carries every offset still
# consistent with the events seen and splits its state where clears go either way.
CLEAR_OFFSETS_OPEN = range(RELEASE_ROW0, TOWER_COUNT_LAST - (N_ROWS - 1) + 1)
CLEAR_OFFSETS = range(CLEAR_OFFSETS_OPEN[0] - MARGIN, CLEAR_OFFSETS_OPEN[-1] + MARGIN + 1)


@dataclass
class TableWrite:
    addr: int
    value: int
    start: int
    done: int


def lut_fields(addr):
    offset = addr - 0x4000
    return offset // 256, (offset % 256) // 8, (offset // 4) % 2


def mask_fields(addr):
    offset = addr - 0x2000
    return offset // 16, (offset % 16) // 4


def mask_word(state, row, word):
    bits = state[row, 32 * word:min(32 * word + 32, N_PHI)]
    return sum(int(bit) << index for index, bit in enumerate(bits))


class TableChain:
    """Contents of one table after each of its writes, in APB order."""

    def __init__(self, name):
        self.name = name
        self.writes = []
        if name == "lut":
            self.states = [CalibLut()]
        else:
            self.states = [np.zeros((N_ROWS, N_PHI), dtype=bool)]

    def add(self, write):
        state = copy.deepcopy(self.states[-1])
        if self.name == "lut":
            eta_bin, bin_index, k = lut_fields(write.addr)
            state.write_field(eta_bin, bin_index, k, write.value)
        else:
            row, word = mask_fields(write.addr)
            width = min(32, N_PHI - 32 * word)
            for index in range(width):
                state[row, 32 * word + index] = bool(write.value >> index & 1)
        self.writes.append(write)
        self.states.append(state)

    def read(self, addr, count=None):
        """Word at addr after the first count writes (all by default)."""
        state = self.states[len(self.writes) if count is None else count]
        if self.name == "lut":
            return state.read_field(*lut_fields(addr))
        return mask_word(state, *mask_fields(addr))

    def bounds(self, phase0):
        """(writes the event must see, writes it may see)."""
        must = sum(1 for w in self.writes if w.done + MARGIN < phase0 + RELEASE_ROW0)
        may = sum(1 for w in self.writes if w.start - MARGIN <= phase0 + PHASE_DECISION)
        return must, may

    def touched_rows(self, first, last, settings, candidates):
        """Rows whose content depends on the writes between states first and last."""
        if first == last:
            return []
        if self.name == "mask":
            return sorted({mask_fields(w.addr)[0] for w in self.writes[first:last]})
        entries = {lut_fields(w.addr)[:2] for w in self.writes[first:last]}
        return sorted({c.row for c in candidates if (settings.calib_bin[c.row], et_bin(c.et)) in entries
                       and not c.sat})


def monotone_choices(rows, low, high):
    """Every non-decreasing assignment of a state index in low..high to the rows."""
    for values in itertools.combinations_with_replacement(range(low, high + 1), len(rows)):
        yield dict(zip(rows, values))


def split_rows(choice):
    """True when the rows of an assignment saw more than one table state."""
    return len(set(choice.values())) > 1


@dataclass
class Fit:
    choice: dict              # table -> {row: writes seen}
    front: EventFront
    cond: object
    listed: list
    result: object
    backend: Backend


@dataclass
class Outcome:
    phase0: int
    bounds: dict              # table -> (must, may)
    low: dict                 # table -> lowest state the event could see
    choice: dict              # table -> {row: writes seen}, of the fit kept
    options: int              # fits of the record
    proven_split: dict        # table -> every fit has rows on both sides of a write
    possible_split: dict      # table -> some fit has


@dataclass
class World:
    """One reading of the HOT_CLEAR timing with the state it leaves."""
    hot: HotMonitor
    backend: Backend
    floor: dict
    offsets: frozenset        # clear offsets still consistent
    taken: int = 0            # HOT_CLEAR writes applied
    history: list = field(default_factory=list)   # per event (masks set, released, count, mask, clears taken)


def _words_match(got, want, first=0, last=REC_WORDS):
    return all((g & ~DROP_BIT if i == 0 else g) == w for i, (g, w) in
               enumerate(zip(got[first:last], want[first:last]), start=first))


def _jet_words(listed):
    return [j.word() for j in listed]


def _record_jets(words):
    return [words[JET_WORD0 + i // 2] >> (32 * (i % 2)) & 0xFFFFFFFF for i in range(12)]


class RaceModel:
    """Runs the reference model of every event with the table content that each of its rows
    may have seen and with every HOT_CLEAR timing still open, and keeps what the record and
    decision of the event show."""

    def __init__(self, bench):
        self.bench = bench
        self.chains = {"lut": TableChain("lut"), "mask": TableChain("mask")}
        self.clears = []           # (start, done) of each HOT_CLEAR write
        self.outcomes = []
        self.expected = []
        self.errors = []
        self.worlds = None
        self._fronts = {}

    # LOGGING
    def log_write(self, table, addr, value, start, done):
        self.chains[table].add(TableWrite(addr, value, start, done))

    def log_clear(self, start, done):
        self.clears.append((start, done))

    def install(self, model):
        """prepare_model hook for check_run."""
        assert not model.hot_clears, "HOT_CLEAR is modelled by the race model here"
        self.worlds = [World(HotMonitor(), model.backend, {"lut": 0, "mask": 0}, frozenset(CLEAR_OFFSETS))]
        self._decisions = {d.cycle: d for d in self.bench.decisions.seen}
        self._records = {((w[0] >> 44) & 0xFFF, (w[0] >> 28) & 0xFFFF): w for _, w in self.bench.records if w}
        model.event = lambda phase0, bcid, event_num, settings, busy=0: self.event(
            model, phase0, bcid, event_num, settings, busy)

    @property
    def hot_states(self):
        """(phase0, count, mask) after each event in the first reading still open."""
        return self.world_hot_states(self.worlds[0])

    def world_hot_states(self, world):
        return [(exp.phase0, h[2], h[3]) for exp, h in zip(self.expected, world.history)]

    # ONE EVENT
    def event(self, model, phase0, bcid, event_num, settings, busy):
        verdicts = link.event_verdicts(model.lane_frames, phase0, bcid, self.bench.slot, self.bench.enable)
        raw = link.event_towers(model.lane_frames, phase0, verdicts)
        record = self._records.get((bcid, event_num & 0xFFFF))
        decision = self._decisions.get(phase0 + PHASE_DECISION)
        if record is None:
            self.errors.append(f"event {event_num} (bcid {bcid}): no record, so the table content it saw "
                               f"cannot be told")
        bounds = {table: chain.bounds(phase0) for table, chain in self.chains.items()}

        survivors = []
        first_try = None
        for world in self.worlds:
            fits, earliest = self._fits(world, raw, verdicts, settings, bcid, event_num, busy, bounds, record,
                                        decision)
            first_try = first_try or (world, earliest)
            if fits:
                survivors.append((world, fits))
        if not survivors:
            world, earliest = first_try if first_try else (self.worlds[0], None)
            self.errors.append(self._no_fit(world, raw, verdicts, settings, bcid, event_num, bounds, record))
            survivors = [(world, [earliest])]

        # the fit kept is the one that leaves the lowest state, which leaves later rows the most room
        new_worlds = []
        kept = None
        for world, fits in survivors:
            low = {t: max(bounds[t][0], world.floor[t]) for t in self.chains}
            last = {t: (lambda fit, t=t: max(fit.choice[t].values()) if fit.choice[t] else low[t])
                    for t in self.chains}
            fit = min(fits, key=lambda f: sum(last[t](f) for t in self.chains))
            floor = {t: min(last[t](f) for f in fits) for t in self.chains}
            if kept is None:
                kept = (fit, fits, low)
            new_worlds += self._advance(world, fit, floor, phase0, raw, verdicts, settings)
        self.worlds = self._merge(new_worlds)

        fit, fits, low = kept
        late = [t for t in self.chains if bounds[t][1] < survivors[0][0].floor[t]]
        if late:
            self.errors.append(f"event {event_num} (bcid {bcid}): an earlier event already showed a {late[0]} "
                               f"write started after this event's decision")
        proven = {t: all(split_rows(f.choice[t]) for f in fits) for t in self.chains}
        possible = {t: any(split_rows(f.choice[t]) for f in fits) for t in self.chains}
        self.outcomes.append(Outcome(phase0, bounds, low, fit.choice, len(fits), proven, possible))
        exp = Expected(phase0, bcid, verdicts, fit.front, fit.result, settings, fit.cond, 0, 0)
        self.expected.append(exp)
        model.backend = fit.backend
        return exp

    def _fits(self, world, raw, verdicts, settings, bcid, event_num, busy, bounds, record, decision):
        low = {t: max(bounds[t][0], world.floor[t]) for t in self.chains}
        high = {t: max(bounds[t][1], low[t]) for t in self.chains}
        auto = world.hot.mask_for_event()
        mask_rows = self.chains["mask"].touched_rows(low["mask"], high["mask"], settings, [])
        fits = []
        earliest = None
        for mask_choice in monotone_choices(mask_rows, low["mask"], high["mask"]):
            front, cond, found = self._front(world, raw, verdicts, auto, mask_choice, low["mask"], settings, bcid,
                                             event_num)
            lut_rows = self.chains["lut"].touched_rows(low["lut"], high["lut"], settings, front.candidates)
            for lut_choice in monotone_choices(lut_rows, low["lut"], high["lut"]):
                listed = self._listed(front, settings, lut_choice, low["lut"])
                cheap = record is None or _record_jets(record) == _jet_words(listed)
                if earliest is not None and not cheap:
                    continue
                backend = copy.deepcopy(world.backend)
                result = backend.decide(front, listed, settings, busy, found)
                fit = Fit({"mask": mask_choice, "lut": lut_choice}, front, cond, listed, result, backend)
                if earliest is None:
                    earliest = fit
                if not cheap:
                    continue
                if decision is not None and (decision.accept, decision.items) != (int(result.accept), result.fired):
                    continue
                if record is not None and not _words_match(record, result.record()):
                    continue
                fits.append(fit)
        return fits, earliest

    def _advance(self, world, fit, floor, phase0, raw, verdicts, settings):
        """The readings that follow a world after the event: one per number of HOT_CLEAR writes
        that the event takes, each with the offsets that give it."""
        by_count = {}
        for offset in world.offsets:
            count = sum(1 for _, done in self.clears[world.taken:] if done < phase0 + offset)
            by_count.setdefault(count, set()).add(offset)
        hot_settings = {k: getattr(settings, k) for k in ("hot_enable", "hot_threshold", "hot_rise", "hot_fall",
                                                          "hot_mask_level", "hot_release_level")}
        out = []
        for count, offsets in sorted(by_count.items()):
            hot = HotMonitor(world.hot.count, world.hot.mask)
            if count:
                hot.request_clear()
            masks_set, masks_released = hot.update(raw, verdicts, hot_settings)
            history = world.history + [(masks_set, masks_released, hot.count.copy(), hot.mask.copy(), count)]
            backend = fit.backend if len(by_count) == 1 else copy.deepcopy(fit.backend)
            out.append(World(hot, backend, dict(floor), frozenset(offsets), world.taken + count, history))
        return out

    @staticmethod
    def _merge(worlds):
        merged = {}
        for world in worlds:
            key = (world.taken, tuple(sorted(world.floor.items())), world.hot.count.tobytes(),
                   world.hot.mask.tobytes(), tuple((h[0], h[1]) for h in world.history))
            if key in merged:
                merged[key].offsets = merged[key].offsets | world.offsets
            else:
                merged[key] = world
        return list(merged.values())

    # MODEL STEPS WITH ROW-WISE TABLES
    def _front(self, world, raw, verdicts, auto, mask_choice, base, settings, bcid, event_num):
        states = self.chains["mask"].states
        manual = np.stack([states[mask_choice.get(row, base)][row] for row in range(N_ROWS)])
        key = (bcid, event_num, manual.tobytes(), auto.tobytes())
        if key not in self._fronts:
            front, cond = event_front(raw, verdicts, manual, auto, settings, bcid, event_num)
            if len(self._fronts) > 64:
                self._fronts.clear()
            self._fronts[key] = (front, cond, world.backend.clusters(front, settings))
        return self._fronts[key]

    def _listed(self, front, settings, lut_choice, base):
        states = self.chains["lut"].states
        out = []
        for c in front.candidates:
            et, sat = states[lut_choice.get(c.row, base)].calibrate(c.et, c.sat, settings.calib_bin[c.row])
            out.append(Jet(1, int(sat), c.row, c.phi, et))
        return jet_list(out)

    def _no_fit(self, world, raw, verdicts, settings, bcid, event_num, bounds, record):
        """Text for an event whose record fits no allowed content, with what would fit row by row."""
        low = {t: max(bounds[t][0], world.floor[t]) for t in self.chains}
        high = {t: max(bounds[t][1], low[t]) for t in self.chains}
        text = (f"event {event_num} (bcid {bcid}): the record fits no table content the rule allows "
                f"(mask writes {low['mask']} to {high['mask']}, LUT writes {low['lut']} to {high['lut']} may be "
                f"seen, HOT_CLEAR offsets {min(world.offsets)} to {max(world.offsets)} open)")
        if record is None:
            return text
        auto = world.hot.mask_for_event()
        base_front, _, _ = self._front(world, raw, verdicts, auto, {}, low["mask"], settings, bcid, event_num)
        seen = sorted((j.row, j.phi, j.et, j.sat) for j in map(Jet.from_word, _record_jets(record)) if j.valid)
        expected = sorted((j.row, j.phi, j.et, j.sat) for j in self._listed(base_front, settings, {}, low["lut"])
                          if j.valid)
        text += f"; record jets {seen}; model with the earliest content {expected} (row, phi, ET, sat)"

        def row_jets(listed, row):
            return sorted((j.phi, j.et, j.sat) for j in listed if j.valid and j.row == row)
        seen_jets = list(map(Jet.from_word, _record_jets(record)))
        fitting = {}
        for table in ("mask", "lut"):
            total = len(self.chains[table].states) - 1
            span = range(max(0, low[table] - 1), min(total, high[table] + 1) + 1)
            for row in self.chains[table].touched_rows(span[0], span[-1], settings, base_front.candidates):
                states = []
                for n in span:
                    if table == "mask":
                        front, _, _ = self._front(world, raw, verdicts, auto, {row: n}, low["mask"], settings, bcid,
                                                  event_num)
                        listed = self._listed(front, settings, {}, low["lut"])
                    else:
                        listed = self._listed(base_front, settings, {row: n}, low["lut"])
                    if row_jets(listed, row) == row_jets(seen_jets, row):
                        states.append(n)
                fitting[f"{table} row {row}"] = states
        return text + f"; writes seen that fit each row alone: {fitting}"

    # AFTER THE RUN
    def resolve(self):
        """Counter figures of every event in each reading still open: a list of lists of
        (masks set, masks released), one per open reading."""
        return [[(h[0], h[1]) for h in world.history] for world in self.worlds]

    def apply_reading(self, index):
        for exp, (masks_set, masks_released, *_rest) in zip(self.expected, self.worlds[index].history):
            exp.masks_set = masks_set
            exp.masks_released = masks_released

    def clear_takers(self, world):
        """Index of the event that took each HOT_CLEAR write in a reading (None when none did)."""
        takers = []
        for index, h in enumerate(world.history):
            takers += [index] * h[4]
        return takers + [None] * (len(self.clears) - len(takers))

    def first_seen(self, table):
        """For every write of a table, where the stream first saw it in the fits kept:
        (event index, last row before, first row seeing it), rows None where the event start
        bounds it, or None when no event was bound to see it."""
        out = []
        for index in range(len(self.chains[table].writes)):
            place = None
            for e, o in enumerate(self.outcomes):
                rows = sorted(o.choice[table].items())
                seen = [row for row, state in rows if state > index]
                if seen:
                    before = [row for row, state in rows if state <= index and row < seen[0]]
                    place = (e, before[-1] if before else None, seen[0])
                    break
                if not rows and o.low[table] > index:
                    place = (e, None, None)
                    break
            out.append(place)
        return out

    def check_order(self, table):
        """Errors where the first row seeing a write comes before the first row seeing the write
        before it, in stream order. A write seen by the first row of an event that uses it may
        have landed before the event, so it counts as seen from the event start."""
        def key(place):
            event, before, first = place
            return (event, -1 if before is None else first)
        places = self.first_seen(table)
        errors = []
        for index in range(1, len(places)):
            a, b = places[index - 1], places[index]
            if a is not None and b is not None and key(b) < key(a):
                errors.append(f"{table} write {index} first seen at {b}, before write {index - 1} at {a}")
        return errors


def hot_read_options(hot_states, start, done, row, phi):
    """Hot-tower words a read may return: the content before or after the update of any event
    in flight during the read, and everything of events decided before it."""
    settled = [i for i, (p0, _, _) in enumerate(hot_states) if p0 + PHASE_DECISION < start - MARGIN]
    begun = [i for i, (p0, _, _) in enumerate(hot_states) if p0 + RELEASE_ROW0 <= done + MARGIN]
    lowest = settled[-1] if settled else -1
    highest = begun[-1] if begun else -1
    options = {}
    for index in range(lowest, highest + 1):
        if index < 0:
            options[index] = 0
        else:
            _, count, mask = hot_states[index]
            options[index] = int(count[row, phi]) | int(mask[row, phi]) << 8
    return options
