from vymodel import jets, towers
from vymodel.rho import rho_estimate
from vymodel.types import EventFront


def event_rho(raw, verdicts, settings):
    """(RHO, G) of an event from its raw rows, its verdicts and RHO_CAP of its bank."""
    # plain ints, so that no numpy width limits the product
    rows = [[int(word) for word in row] for row in raw]
    _, rho, good = rho_estimate(rows, list(verdicts), settings.rho_cap)
    return rho, good


def event_front(raw, verdicts, manual, auto_mask, settings, bcid, event_num):
    """Front half of one event: RHO and G, conditioned towers and jet candidates.

    raw holds the tower words as released (64, 72), with zero for the rows a
    lane did not send. Returns (EventFront, CondEvent).
    """
    rho, good = event_rho(raw, verdicts, settings)
    cond = towers.condition_settings(raw, verdicts, manual, auto_mask, settings)
    found = jets.find_jets_settings(cond.et, cond.sat, settings, rho)
    front = EventFront(bcid=bcid, event_num=event_num & 0xFFFF, quality_flags=cond.quality_flags,
                       quality_lanes=cond.quality_lanes, zs_count=cond.zs_count,
                       candidates=found.candidates, cond=cond, rho=rho, good=good, raw=raw,
                       verdicts=list(verdicts))
    return front, cond
