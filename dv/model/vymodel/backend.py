from dataclasses import dataclass

from .calib import CalibLut
from .sort import jet_list, calibrated_jets
from .sums import energy_sums, Sums
from .mass import pair_masses, Masses
from .menu import Menu
from .throttle import Throttle
from .record import record_words


@dataclass
class BackendResult:
    bcid: int
    event_num: int
    quality_flags: int
    quality_lanes: int
    jets: list
    sums: Sums
    masses: Masses
    counts: list
    true: int
    fired: int
    eligible: int
    accept: bool
    veto: int
    cost: int

    def record(self, drop=False):
        return record_words(self.bcid, self.event_num, drop, self.accept, self.quality_flags,
                            self.quality_lanes, self.jets, self.sums, self.masses, self.fired,
                            self.eligible, self.veto)


class Backend:
    """Stateful parts: calibration LUT, prescaler accumulators and buckets."""

    def __init__(self):
        self.lut = CalibLut()
        self.menu = Menu()
        self.throttle = Throttle()

    def reset(self):
        self.lut.reset()
        self.menu.reset()
        self.throttle.reset()

    def event(self, front, settings, busy):
        return self.decide(front, jet_list(calibrated_jets(front.candidates, settings, self.lut)),
                           settings, busy)

    def decide(self, front, jets, settings, busy):
        """Sums, masses, menu and throttle of an event whose jet list is given."""
        sums = energy_sums(jets, settings)
        masses = pair_masses(jets, settings)
        menu = self.menu.event(jets, sums, masses, front.quality_flags, settings)
        decision = self.throttle.event(menu.fired, front.zs_count, busy, settings)
        return BackendResult(front.bcid, front.event_num, front.quality_flags, front.quality_lanes,
                             jets, sums, masses, menu.counts, menu.true, menu.fired,
                             decision.eligible, decision.accept, decision.veto, decision.cost)
