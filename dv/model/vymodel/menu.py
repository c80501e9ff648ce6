from dataclasses import dataclass, field

from vymodel.settings import JetMhtCond

N_ITEMS = 32
N_JET_CONDS = 8
N_CLUS_CONDS = 8
N_TRIJET_WINDOWS = 4
N_JET_MHT_CONDS = 4
N_JETS = 12
PRESCALE_ONE = 256
ACC_W = 24


def jet_counts(jets, settings):
    return [sum(1 for j in jets if j.valid and j.et >= c.et and c.eta_min <= j.row <= c.eta_max)
            for c in settings.jet_cond]


def cond_counts(candidates, conds):
    """Count of listed candidates of one kind that meet each of its conditions."""
    listed = [c for c in (candidates or []) if c is not None]
    return [sum(1 for c in listed if c.et >= k.et and k.eta_min <= c.row <= k.eta_max and (c.iso or not k.iso))
            for k in conds]


def jet_mht_counts(jets, dphi_mht, conds):
    """Count of the first LEAD listed jets that meet each jet-MHT condition."""
    out = []
    for c in conds:
        lead = min(c.lead, N_JETS)
        out.append(sum(1 for j, d in zip(jets[:lead], dphi_mht[:lead])
                       if j.valid and j.et >= c.et and c.eta_min <= j.row <= c.eta_max
                       and c.dphi_low <= d <= c.dphi_high))
    return out


def jet_mht_term(item, jet_mht, sums, conds):
    """Jet-MHT term of an item, false in either mode when the MHT threshold fails."""
    cond = conds[item.jet_mht_sel]
    if not (sums.mht_pass >> cond.mht_sel) & 1:
        return False
    count = jet_mht[item.jet_mht_sel]
    return count <= item.jet_mht_count if item.jet_mht_at_most else count >= item.jet_mht_count


def item_true(item, counts, sums, masses, quality_flags, eg_counts=None, tau_counts=None, trijets=None,
              jet_mht=None, jet_mht_conds=None):
    """trijets carries the trijet window counts (win_count), jet_mht the jet-MHT counts and
    jet_mht_conds the conditions they come from; all three default to an event without them."""
    eg_counts = eg_counts if eg_counts is not None else [0] * N_CLUS_CONDS
    tau_counts = tau_counts if tau_counts is not None else [0] * N_CLUS_CONDS
    trijet_counts = trijets.win_count if trijets is not None else [0] * N_TRIJET_WINDOWS
    jet_mht = jet_mht if jet_mht is not None else [0] * N_JET_MHT_CONDS
    if jet_mht_conds is None:
        jet_mht_conds = [JetMhtCond() for _ in range(N_JET_MHT_CONDS)]
    terms = []
    if item.use_jet:
        terms.append(counts[item.jet_sel] >= item.jet_min)
    if item.use_ht:
        terms.append(bool((sums.ht_pass >> item.ht_sel) & 1))
    if item.use_mht:
        terms.append(bool((sums.mht_pass >> item.mht_sel) & 1))
    if item.use_mass:
        terms.append(masses.win_count[item.win_sel] >= item.win_min)
    if item.use_veto:
        terms.append((quality_flags & item.veto_mask) == 0)
    if item.use_eg:
        terms.append(eg_counts[item.eg_sel] >= item.eg_min)
    if item.use_tau:
        terms.append(tau_counts[item.tau_sel] >= item.tau_min)
    if item.use_trijet:
        terms.append(trijet_counts[item.trijet_sel] >= item.trijet_min)
    if item.use_jet_mht:
        terms.append(jet_mht_term(item, jet_mht, sums, jet_mht_conds))
    return bool(terms) and all(terms)


@dataclass
class MenuResult:
    counts: list
    eg_counts: list = field(default_factory=lambda: [0] * N_CLUS_CONDS)
    tau_counts: list = field(default_factory=lambda: [0] * N_CLUS_CONDS)
    jet_mht_counts: list = field(default_factory=lambda: [0] * N_JET_MHT_CONDS)
    true: int = 0
    passed: int = 0
    fired: int = 0


@dataclass
class Menu:
    acc: list = field(default_factory=lambda: [0] * N_ITEMS)

    def reset(self):
        self.acc = [0] * N_ITEMS

    def prescale(self, index, ratio):
        """One true event of an item through its prescaler; True when it passes."""
        ratio = max(ratio, PRESCALE_ONE)
        a = self.acc[index] + PRESCALE_ONE
        if a >= ratio:
            self.acc[index] = a - ratio
            passed = True
        else:
            self.acc[index] = a
            passed = False
        assert self.acc[index] < (1 << ACC_W)
        return passed

    def event(self, jets, sums, masses, quality_flags, settings, eg_list=None, tau_list=None, trijets=None):
        """One event; eg_list and tau_list are the candidate lists (Candidate or None entries),
        trijets the trijet result (None counts no triplet)."""
        counts = jet_counts(jets, settings)
        result = MenuResult(counts, cond_counts(eg_list, settings.eg_cond), cond_counts(tau_list, settings.tau_cond),
                            jet_mht_counts(jets, sums.dphi_mht, settings.jet_mht_cond))
        for i, item in enumerate(settings.item):
            if not item_true(item, counts, sums, masses, quality_flags, result.eg_counts, result.tau_counts,
                             trijets, result.jet_mht_counts, settings.jet_mht_cond):
                continue
            result.true |= 1 << i
            if self.prescale(i, item.prescale):
                result.passed |= 1 << i
        result.fired = result.passed & ~settings.item_mask & ((1 << N_ITEMS) - 1)
        return result
