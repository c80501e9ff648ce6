from vymodel import link

FRAME_SPAN = 57     # header to trailer of a clean frame


class ModelBench:
    """The bench as the model reads it, with the enables and SLOT of the event being modelled."""

    def __init__(self, tb):
        self._tb = tb
        self.slot = tb.slot
        self.enable = tb.enable

    def __getattr__(self, name):
        return getattr(self._tb, name)


def events_take(enable, slot):
    """Model hook: every event takes the enables and SLOT in force at its phase 72."""
    def one(register, name, phase0):
        values = register.for_event(phase0)
        if len(values) != 1:
            raise AssertionError(f"{name} written within phases 70 to 72 of the event at {phase0}: "
                                 f"the test must keep out of that window")
        return values.pop()

    def prepare(model):
        model.bench = ModelBench(model.bench)
        plain = model.event

        def event(phase0, *args, **kwargs):
            model.bench.enable = one(enable, "LANE_ENABLE", phase0)
            model.bench.slot = one(slot, "SLOT", phase0)
            return plain(phase0, *args, **kwargs)
        model.event = event
    return prepare


# OTHER READINGS
def _enabled_at_header(lane_frames, enable):
    return [[frame for frame in frames if enable.at(frame.header_clock) >> lane & 1]
            for lane, frames in enumerate(lane_frames)]


def other_readings(lane_frames, q0, slot, enable, orbit):
    """Locks of a search from q0 if the design took the enables or SLOT at another point
    than the specification. A test of the rule needs these to differ from its lock."""
    close = q0 + link.RECORD_END
    return {
        "enables at q = 0": link.predict_lock(lane_frames, q0, slot, enable.at(q0), orbit),
        "enables at the first event": link.predict_lock(lane_frames, q0, slot, enable.at(q0 + link.START_MIN),
                                                        orbit),
        "records of lanes enabled at the header": link.predict_lock(_enabled_at_header(lane_frames, enable), q0,
                                                                    slot, enable, orbit),
        "SLOT at q = 0": link.predict_lock(lane_frames, q0, slot.at(q0), enable, orbit),
        "SLOT at the frame end": link.predict_lock(lane_frames, q0, lambda clock: slot.at(clock + FRAME_SPAN),
                                                   enable, orbit),
        "SLOT at q = 324": link.predict_lock(lane_frames, q0, slot.at(close), enable, orbit),
    }


def outcome(lock):
    return (lock.locked, lock.first_event, lock.first_bcid) if lock.locked else (False,)


def check_rule_decides(lane_frames, q0_range, slot, enable, orbit, readings):
    """The lock by the rule differs from the lock of every reading named, for every q0."""
    for q0 in q0_range:
        rule = outcome(link.predict_lock(lane_frames, q0, slot, enable, orbit))
        others = other_readings(lane_frames, q0, slot, enable, orbit)
        for name in readings:
            assert outcome(others[name]) != rule, (f"search from {q0}: {name} gives the lock of the rule "
                                                   f"{rule}, so the test cannot tell them apart")
