from dataclasses import dataclass

from .settings import N_BUCKETS, N_ITEMS, GLOBAL_BUCKET

VETO_BUSY = 0
VETO_RULE = 1
VETO_GLOBAL = 2
VETO_NO_ITEM = 3

# DAQ busy counts at the level it had in the clock three before the decision
# pulse (phase 178), which the rising edge ending that clock samples into the
# synchronizer.
BUSY_SAMPLE_LEAD = 3

# Rule fields outside their ranges: N above 16 acts as 16, W = 0 acts as 1.
RULE_MAX_ACCEPTS = 16
RULE_MIN_WINDOW = 1


def sampled_busy(level_in_clock, decision_clock):
    """Busy as the decision at decision_clock uses it, from level_in_clock(clock) -> 0 or 1."""
    return bool(level_in_clock(decision_clock - BUSY_SAMPLE_LEAD))


@dataclass
class Decision:
    accept: bool
    eligible: int
    veto: int
    cost: int
    levels_before: list
    levels_after: list


class Throttle:
    def __init__(self):
        self.reset()

    def reset(self):
        self.level = [0] * N_BUCKETS
        self.accepts = [0]  # running count of accepts, one entry per event
        self.veto_count = [0] * 4

    def accepts_before(self, events):
        """Accepts in the given number of events before this one, none for a count below one."""
        events = max(0, min(events, len(self.accepts) - 1))
        return self.accepts[-1] - self.accepts[-1 - events]

    def rules_allow(self, settings):
        for rule in settings.rule:
            limit = min(rule.max_accepts, RULE_MAX_ACCEPTS)
            window = max(rule.window, RULE_MIN_WINDOW)
            if rule.enable and self.accepts_before(window - 1) >= limit:
                return False
        return True

    def event(self, fired, zs_count, busy, settings):
        cost = settings.cost(zs_count)
        for b in range(N_BUCKETS):
            self.level[b] = min(self.level[b] + settings.bucket[b].credit, settings.bucket[b].depth)
        before = list(self.level)

        eligible = 0
        for i in range(N_ITEMS):
            if (fired >> i) & 1 and self.level[i] >= cost:
                eligible |= 1 << i
        global_ok = self.level[GLOBAL_BUCKET] >= cost
        rule_ok = self.rules_allow(settings)
        accept = bool(eligible) and global_ok and rule_ok and not busy

        veto = 0
        if fired and not accept:
            causes = [(VETO_BUSY, busy), (VETO_RULE, not rule_ok), (VETO_GLOBAL, not global_ok),
                      (VETO_NO_ITEM, not eligible)]
            for bit, held in causes:
                if held:
                    veto |= 1 << bit
                    self.veto_count[bit] += 1

        if accept:
            self.level[GLOBAL_BUCKET] -= cost
            for i in range(N_ITEMS):
                if (eligible >> i) & 1:
                    self.level[i] -= cost
        assert all(0 <= lv for lv in self.level)
        self.accepts.append(self.accepts[-1] + int(accept))
        return Decision(accept, eligible, veto, cost, before, list(self.level))
