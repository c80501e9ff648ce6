from dataclasses import dataclass

from .calib import CalibLut
from .clusters import ClusterEvent, IsoTables, find_candidates_settings
from .sort import jet_list, calibrated_jets
from .sums import energy_sums, Sums
from .mass import pair_masses, Masses
from .trijet import trijets, Trijets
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
    clusters: ClusterEvent = None
    eg_counts: list = None
    tau_counts: list = None
    trijets: Trijets = None
    jet_mht_counts: list = None
    rho: int = 0
    good: int = 0

    def record(self, drop=False):
        clusters = self.clusters if self.clusters is not None else ClusterEvent.empty()
        return record_words(self.bcid, self.event_num, drop, self.accept, self.quality_flags,
                            self.quality_lanes, self.jets, self.sums, self.masses, self.fired,
                            self.eligible, self.veto, clusters.eg_list, clusters.tau_list,
                            clusters.eg_found, clusters.tau_found, self.trijets, self.rho, self.good)


class Backend:
    """Stateful parts: calibration LUT, isolation tables, prescaler accumulators and buckets."""

    def __init__(self):
        self.lut = CalibLut()
        self.iso = IsoTables()
        self.menu = Menu()
        self.throttle = Throttle()

    def reset(self):
        self.lut.reset()
        self.iso.reset()
        self.menu.reset()
        self.throttle.reset()

    def clusters(self, front, settings):
        """Candidates of an event from the conditioned towers it carries (none without them)."""
        cond = getattr(front, "cond", None)
        if cond is None:
            return ClusterEvent.empty()
        return find_candidates_settings(cond.et, cond.sat, cond.em, settings, self.iso.eg, self.iso.tau,
                                        getattr(front, "rho", 0))

    def event(self, front, settings, busy):
        return self.decide(front, jet_list(calibrated_jets(front.candidates, settings, self.lut)),
                           settings, busy)

    def decide(self, front, jets, settings, busy, clusters=None):
        """Sums, masses, trijets, menu and throttle of an event whose jet list is given.

        The candidates are found from front.cond with the current isolation
        tables unless they are given.
        """
        if clusters is None:
            clusters = self.clusters(front, settings)
        sums = energy_sums(jets, settings)
        masses = pair_masses(jets, settings)
        triplets = trijets(jets, masses, settings)
        menu = self.menu.event(jets, sums, masses, front.quality_flags, settings,
                               eg_list=clusters.eg_list, tau_list=clusters.tau_list, trijets=triplets)
        decision = self.throttle.event(menu.fired, front.zs_count, busy, settings)
        return BackendResult(front.bcid, front.event_num, front.quality_flags, front.quality_lanes,
                             jets, sums, masses, menu.counts, menu.true, menu.fired,
                             decision.eligible, decision.accept, decision.veto, decision.cost,
                             clusters, menu.eg_counts, menu.tau_counts, triplets, menu.jet_mht_counts,
                             getattr(front, "rho", 0), getattr(front, "good", 0))
