import copy
import itertools
from dataclasses import dataclass

import numpy as np

from vymodel import jets, link, towers
from vymodel.calib import CalibLut
from vymodel.sort import Jet, jet_list
from vymodel.types import EventFront
from vytb.top import Expected

N_ROWS = 56
N_PHI = 72
RELEASE_ROW0 = 73
PHASE_DECISION = 175

# The testbench stamps an APB transfer with the clock in which it was issued and
# the clock of PREADY. Both are widened by one clock before the rule below is
# applied, so that a stamp one clock off never turns an allowed outcome into a
# failure.
MARGIN = 1

# RULE FOR TABLE WRITES THAT RACE EVENTS
# The specification (section Settings) and the interface note (sections Table
# windows and Concurrent requests) give:
#   * table writes are not banked and are carried out between rows or between
#     events, so an event in flight (row 0 release to decision) may see the old
#     or the new content of the word written;
#   * an event whose row 0 is released after the write completed is not in
#     flight during it and sees the new content;
#   * an event decided before the write started sees the old content.
# We take "between rows" to mean that a write lands at one point of the row
# stream. Rows of an event pass every unit in order and events pass in order, so
# for one table the uses (event, row) in stream order see the writes in APB
# order: once a row sees a write, every later row of that event and every later
# event sees it too, and a later write never shows without an earlier one. Two
# writes to one word therefore give old, first, then second, never back.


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
            eta_bin, et_bin, k = lut_fields(write.addr)
            state.write_field(eta_bin, et_bin, k, write.value)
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

    def touched_rows(self, first, last, settings, candidate_rows):
        """Rows that use a word written between states first and last."""
        if first == last:
            return []
        if self.name == "mask":
            return sorted({mask_fields(w.addr)[0] for w in self.writes[first:last]})
        bins = {lut_fields(w.addr)[0] for w in self.writes[first:last]}
        return sorted({row for row in candidate_rows if settings.calib_bin[row] in bins})


def monotone_choices(rows, low, high):
    """Every non-decreasing assignment of a state index in low..high to the rows."""
    for values in itertools.combinations_with_replacement(range(low, high + 1), len(rows)):
        yield dict(zip(rows, values))


def record_jets(records, bcid, event_num):
    for _, words in records:
        if len(words) > 7 and (words[0] >> 44) & 0xFFF == bcid and (words[0] >> 28) & 0xFFFF == event_num:
            return [words[2 + i // 2] >> (32 * (i % 2)) & 0xFFFFFFFF for i in range(12)]
    return None


@dataclass
class Outcome:
    phase0: int
    bounds: dict            # table -> (must, may)
    choice: dict            # table -> {row: writes seen}
    options: int            # assignments that fit the record


class RaceModel:
    """Runs the reference model of every event with the table content that each of its rows
    may have seen, and keeps the content that the listed jets of the record show."""

    def __init__(self, bench):
        self.bench = bench
        self.chains = {"lut": TableChain("lut"), "mask": TableChain("mask")}
        self.floor = {"lut": 0, "mask": 0}
        self.outcomes = []
        self.hot_states = []       # (phase0, count, mask) after each event
        self.errors = []
        self._fronts = {}

    def log_write(self, table, addr, value, start, done):
        self.chains[table].add(TableWrite(addr, value, start, done))

    def install(self, model):
        """prepare_model hook for check_run."""
        model.event = lambda phase0, bcid, event_num, settings, busy=0: self.event(
            model, phase0, bcid, event_num, settings, busy)

    def _rows_view(self, table, choice, base):
        states = self.chains[table].states
        return lambda row: states[choice.get(row, base)]

    def event(self, model, phase0, bcid, event_num, settings, busy):
        assert not model.hot_clears, "HOT_CLEAR is not modelled here"
        verdicts = link.event_verdicts(model.lane_frames, phase0, bcid, self.bench.slot, self.bench.enable)
        raw = link.event_towers(model.lane_frames, phase0, verdicts)
        auto = model.hot.mask_for_event()
        observed = record_jets(self.bench.records, bcid, event_num & 0xFFFF)
        bounds = {table: chain.bounds(phase0) for table, chain in self.chains.items()}
        low = {table: max(bounds[table][0], self.floor[table]) for table in self.chains}
        high = {table: max(bounds[table][1], low[table]) for table in self.chains}
        if any(bounds[t][1] < self.floor[t] for t in self.chains):
            self.errors.append(f"event {event_num} (bcid {bcid}): an earlier event already showed a write "
                               f"started after this event's decision")

        mask_rows = self.chains["mask"].touched_rows(low["mask"], high["mask"], settings, [])
        fits = []
        tried = 0
        first = None
        for mask_choice in monotone_choices(mask_rows, low["mask"], high["mask"]):
            front, cond = self._front(raw, verdicts, auto, mask_choice, low["mask"], settings, bcid, event_num)
            cand_rows = sorted({c.row for c in front.candidates})
            lut_rows = self.chains["lut"].touched_rows(low["lut"], high["lut"], settings, cand_rows)
            for lut_choice in monotone_choices(lut_rows, low["lut"], high["lut"]):
                tried += 1
                listed = self._listed(front, settings, lut_choice, low["lut"])
                if first is None:
                    first = (mask_choice, lut_choice, front, cond, listed)
                if observed is None or [j.word() for j in listed] == observed:
                    fits.append((mask_choice, lut_choice, front, cond, listed))

        if observed is None:
            self.errors.append(f"event {event_num} (bcid {bcid}): no record, so the table content it saw "
                               f"cannot be told")
        if not fits:
            self.errors.append(self._no_fit(event_num, bcid, observed, first, raw, verdicts, auto, settings,
                                            low, high))
            fits = [first]

        def last(choice, table):
            return max(choice.values()) if choice else low[table]
        for table, index in (("mask", 0), ("lut", 1)):
            self.floor[table] = min(last(fit[index], table) for fit in fits)
        mask_choice, lut_choice, front, cond, listed = min(
            fits, key=lambda fit: last(fit[0], "mask") + last(fit[1], "lut"))
        self.outcomes.append(Outcome(phase0, bounds, {"mask": mask_choice, "lut": lut_choice}, len(fits)))

        masks_set, masks_released = model.hot.update(raw, verdicts, {k: getattr(settings, k) for k in (
            "hot_enable", "hot_threshold", "hot_rise", "hot_fall", "hot_mask_level", "hot_release_level")})
        self.hot_states.append((phase0, model.hot.count.copy(), model.hot.mask.copy()))
        result = model.backend.decide(front, listed, settings, busy)
        return Expected(phase0, bcid, verdicts, front, result, settings, cond, masks_set, masks_released)

    # MODEL STEPS WITH ROW-WISE TABLES
    def _front(self, raw, verdicts, auto, mask_choice, base, settings, bcid, event_num):
        view = self._rows_view("mask", mask_choice, base)
        manual = np.stack([view(row)[row] for row in range(N_ROWS)])
        key = (bcid, event_num, manual.tobytes())
        if key not in self._fronts:
            cond = towers.condition(raw, verdicts, manual, auto, settings.hot_enable, settings.eta_scale,
                                    settings.zs_threshold)
            found = jets.find_jets(cond.et, cond.sat, settings.seed_threshold)
            front = EventFront(bcid=bcid, event_num=event_num & 0xFFFF, quality_flags=cond.quality_flags,
                               quality_lanes=cond.quality_lanes, zs_count=cond.zs_count,
                               candidates=found.candidates)
            if len(self._fronts) > 64:
                self._fronts.clear()
            self._fronts[key] = (front, cond)
        return self._fronts[key]

    def _listed(self, front, settings, lut_choice, base):
        view = self._rows_view("lut", lut_choice, base)
        out = []
        for c in front.candidates:
            et, sat = view(c.row).calibrate(c.et, c.sat, settings.calib_bin[c.row])
            out.append(Jet(1, int(sat), c.row, c.phi, et))
        return jet_list(out)

    def _no_fit(self, event_num, bcid, observed, first, raw, verdicts, auto, settings, low, high):
        """Text for an event whose listed jets fit no allowed content, with what would fit."""
        text = (f"event {event_num} (bcid {bcid}): listed jets fit no table content the rule allows "
                f"(mask writes {low['mask']} to {high['mask']}, LUT writes {low['lut']} to {high['lut']} "
                f"may be seen)")
        if observed is None:
            return text
        seen = sorted((j.row, j.phi, j.et, j.sat) for j in map(Jet.from_word, observed) if j.valid)
        expected = sorted((j.row, j.phi, j.et, j.sat) for j in first[4] if j.valid)
        text += f"; record jets {seen}; model with the earliest content {expected} (row, phi, ET, sat)"

        # per row, the contents near the allowed ones that give the jets seen in that row
        def row_jets(listed, row):
            return sorted((j.phi, j.et, j.sat) for j in listed if j.valid and j.row == row)
        seen_jets = list(map(Jet.from_word, observed))
        fitting = {}
        for table in ("mask", "lut"):
            total = len(self.chains[table].states) - 1
            span = range(max(0, low[table] - 1), min(total, high[table] + 1) + 1)
            base_front, _ = self._front(raw, verdicts, auto, {}, low["mask"], settings, bcid, event_num)
            rows = self.chains[table].touched_rows(span[0], span[-1], settings,
                                                   sorted({c.row for c in base_front.candidates}))
            for row in rows:
                states = []
                for n in span:
                    if table == "mask":
                        front, _ = self._front(raw, verdicts, auto, {row: n}, low["mask"], settings, bcid,
                                               event_num)
                        listed = self._listed(front, settings, {}, low["lut"])
                    else:
                        listed = self._listed(base_front, settings, {row: n}, low["lut"])
                    if row_jets(listed, row) == row_jets(seen_jets, row):
                        states.append(n)
                fitting[f"{table} row {row}"] = states
        return text + f"; writes seen that fit each row alone: {fitting}"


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
