import dataclasses
from dataclasses import dataclass

from vymodel import clusters
from vymodel.clusters import EG, KINDS, TAU, IsoTables, find_candidates
from vymodel.record import EG_WORD0, TAU_WORD0
from vytb.top import table_write_bounds

LIST_WORD0 = {EG: EG_WORD0, TAU: TAU_WORD0}

# RULE FOR ISOLATION WRITES THAT RACE EVENTS
# The interface note (Table windows) and the specification (Isolation, Settings)
# give: the tables are not banked, a write lands between rows or between events,
# writes land in APB order, once a row sees a write every later row and event
# sees it, an event whose release starts after the write's pready sees it, and
# the candidates of one row of one kind see one table state. So for each kind the
# rows of the event stream see the writes of that kind in order: every event
# splits its rows into a prefix on older and a suffix on newer content, and the
# split never goes back. The isolation flags of the listed candidates show the
# state of every row that has a listed candidate.


@dataclass
class Outcome:
    phase0: int
    kind: int
    must: int
    may: int
    rows: dict                # row -> writes of the kind seen
    fits: bool


def record_entries(words, kind):
    """The 12 listed candidate words of one kind in a record."""
    word0 = LIST_WORD0[kind]
    return [(words[word0 + i // 2] >> (32 * (i % 2))) & 0xFFFFFFFF for i in range(clusters.N_LIST)]


class IsoRace:
    """Candidates of every event with the isolation table content that each of its rows may
    have seen, fitted to the isolation flags of the record."""

    def __init__(self, bench):
        self.bench = bench
        self.floor = {EG: 0, TAU: 0}
        self.outcomes = []
        self.errors = []
        self._states = {}

    def install(self, model):
        """prepare_model hook for check_run."""
        model.clusters_of = lambda m, phase0, front, settings: self.clusters_of(phase0, front, settings)

    def writes(self, kind):
        return [w for w in self.bench.iso_writes if w.kind == kind]

    def state(self, kind, count):
        """Table of one kind after its first count writes."""
        key = (kind, count)
        if key not in self._states:
            table = IsoTables()
            for w in self.writes(kind)[:count]:
                table.set(kind, w.eta_bin, w.et_bin, w.value)
            self._states[key] = table.table[kind].copy()
        return self._states[key]

    def _find(self, cond, settings, eg_count, tau_count):
        return find_candidates(cond.et, cond.sat, cond.em, settings.calib_bin, settings.eg_seed_threshold,
                               settings.tau_seed_threshold, self.state(EG, eg_count), self.state(TAU, tau_count))

    def clusters_of(self, phase0, front, settings):
        cond = front.cond
        words = self._record(front.bcid, front.event_num)
        bounds = {}
        for kind in (EG, TAU):
            must, may = table_write_bounds(self.writes(kind), phase0)
            if may < self.floor[kind]:
                self.errors.append(f"event {front.event_num} (bcid {front.bcid}): an earlier event already "
                                   f"showed {KINDS[kind]} write {self.floor[kind] - 1}, which started after "
                                   f"this event's decision")
            low = max(must, self.floor[kind])
            bounds[kind] = (must, may, low, max(may, low))
        base = self._find(cond, settings, bounds[EG][2], bounds[TAU][2])
        lists = {}
        for kind in (EG, TAU):
            must, may, low, high = bounds[kind]
            by_state = {}
            for count in range(low, high + 1):
                found = base if count == low else self._find(
                    cond, settings, count if kind == EG else bounds[EG][2], count if kind == TAU else bounds[TAU][2])
                by_state[count] = found.eg_list if kind == EG else found.tau_list
            lists[kind] = self._fit(front, kind, phase0, must, may, low, high, by_state, words)
        return dataclasses.replace(base, eg_list=lists[EG], tau_list=lists[TAU])

    def _record(self, bcid, event_num):
        for _, words in self.bench.records:
            if words and ((words[0] >> 44) & 0xFFF, (words[0] >> 28) & 0xFFFF) == (bcid, event_num):
                return words
        return None

    def _fit(self, front, kind, phase0, must, may, low, high, by_state, words):
        """The list of one kind whose rows take the states that fit the record, or the oldest
        allowed content when none fits (the record check then reports the difference)."""
        listed = by_state[low]
        rows = sorted({c.row for c in listed if c is not None})
        if words is None:
            self.errors.append(f"event {front.event_num} (bcid {front.bcid}): no record, so the isolation "
                               f"content it saw cannot be told")
            self.outcomes.append(Outcome(phase0, kind, must, may, {}, False))
            return listed
        seen = record_entries(words, kind)
        choice = {}
        previous = low
        fits = True
        for row in rows:
            entries = [i for i, c in enumerate(listed) if c is not None and c.row == row]
            states = [n for n in range(previous, high + 1)
                      if all(clusters.candidate_word(by_state[n][i]) == seen[i] for i in entries)]
            if not states:
                fits = False
                break
            choice[row] = states[0]
            previous = states[0]
        if not fits:
            shown = {row: [n for n in range(low, high + 1)
                           if all(clusters.candidate_word(by_state[n][i]) == seen[i]
                                  for i, c in enumerate(listed) if c is not None and c.row == row)]
                     for row in rows}
            self.errors.append(f"event {front.event_num} (bcid {front.bcid}): the {KINDS[kind]} isolation flags "
                               f"fit no split of the rows over {KINDS[kind]} writes {low} to {high} in stream "
                               f"order (writes of each row that fit its flags alone: {shown})")
            choice = {row: low for row in rows}
        self.floor[kind] = max(choice.values()) if choice else low
        self.outcomes.append(Outcome(phase0, kind, must, may, choice, fits))
        return [by_state[choice[c.row]][i] if c is not None else None for i, c in enumerate(listed)]

    def unseen_writes(self, kind):
        """Writes that no event was bound to see before the next write to the same entry may
        have landed, so that losing them would pass unnoticed. The first of two writes to one
        entry back to back is left out."""
        writes = self.writes(kind)
        outcomes = [o for o in self.outcomes if o.kind == kind]
        unseen = []
        for index, write in enumerate(writes):
            later = [j for j in range(index + 1, len(writes)) if writes[j].addr == write.addr]
            replaced = later[0] if later else len(writes)
            if replaced < len(writes) and writes[replaced].start <= write.done + 2:
                continue
            if not any(o.must > index and o.may <= replaced for o in outcomes):
                unseen.append(index)
        return unseen

    def races(self, kind):
        """Events in which a write of the kind may have landed."""
        return [o for o in self.outcomes if o.kind == kind and o.must < o.may]

    def split_events(self, kind):
        """Events whose rows show two contents of the table."""
        return [o for o in self.outcomes if o.kind == kind and len(set(o.rows.values())) > 1]

    def report(self, log):
        for o in self.outcomes:
            if o.must < o.may or len(set(o.rows.values())) > 1:
                log.info(f"event at phase 0 {o.phase0}: {KINDS[o.kind]} writes {o.must} sure, {o.may} possible, "
                         f"rows saw {o.rows}")
        for kind in (EG, TAU):
            for index, w in enumerate(self.writes(kind)):
                log.info(f"{KINDS[kind]} write {index}: bin {w.eta_bin}, ET bin {w.et_bin} = {w.value} at clocks "
                         f"{w.start} to {w.done}")

