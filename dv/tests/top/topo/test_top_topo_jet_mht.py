import math

import cocotb

from forward.forward_bench import Sessions, always_settings, patterns_decided, require
from topo.topo_bench import (COLUMN_RAD, RecordChecks, column_distance, float_column, jet_mht_counts_of, jet_towers,
                             mht_components, record_topo, records_by_bcid, require_listed, set_items)
from vymodel import sums
from vymodel.geometry import N_PHI
from vymodel.towers import ET_FULL
from vytb.scenario import LONG

LEAD_IN = 8
ALL_ROWS = (0, 63)


def cycling(patterns):
    words = [jet_towers(p).words() for p in patterns]
    return lambda k: words[k % len(words)]


def jet_mht_settings():
    """Settings with an item that fires on every event and MHT threshold 0 set to 0, which every event
    passes."""
    s = always_settings()
    s.mht2_threshold[0] = 0
    return s


def set_cond(cond, et=0, rows=ALL_ROWS, dphi=(0, 36), lead=12, mht_sel=0):
    cond.et = et
    cond.eta_min, cond.eta_max = rows
    cond.dphi_low, cond.dphi_high = dphi
    cond.lead = lead
    cond.mht_sel = mht_sel


def jet_mht_item(cond, count, at_most, **older):
    return dict(use_jet_mht=1, jet_mht_sel=cond, jet_mht_count=count, jet_mht_at_most=int(at_most), **older)


def check_records(runs, checks):
    """The checks of every record kept that do not use the model's event results."""
    errors = checks.check(runs.sc.tb)
    checks.report()
    assert not errors, errors[:5]


# DR18: BACK-TO-BACK SATURATED JETS
def back_to_back_patterns():
    sat_pair = [(30, 2, 1023, True), (30, 38, 1023, True)]
    turned = [(30, 20, 1023, True), (30, 56, 1023, True)]
    small = [(10, 20, 40)]
    return [sat_pair, turned, sat_pair + small, sat_pair + [(10, 20, 43)], sat_pair + [(10, 20, 37)]]


def veto_cond(cond, mht_sel):
    """The minimum-dPhi veto: no jet of the leading four within 4 columns of the MHT."""
    set_cond(cond, dphi=(0, 4), lead=4, mht_sel=mht_sel)


@cocotb.test()
async def test_topo_dr18_back_to_back(dut):
    """DR18: two saturated jets at columns 2 and 38 give a zero MHT, MHT_PHI 0 and dPhi 2 and 34, and the
    same event turned by 18 columns gives dPhi 20 and 16. A jet-MHT condition on MHT threshold 0 evaluates on
    MHT_PHI 0 in both modes, one on a threshold above 0 is false in both modes, and events just above and just
    below a threshold follow it."""
    patterns = back_to_back_patterns()
    mx, my = mht_components(patterns[2])
    at_threshold = mx * mx + my * my
    for p in patterns[:2]:
        require(mht_components(p) == (0, 0), f"pattern {p} has MHT {mht_components(p)}")
    above = [mht_components(p) for p in patterns[3:]]
    require(above[0][0] ** 2 + above[0][1] ** 2 > at_threshold + 1
            and 0 < above[1][0] ** 2 + above[1][1] ** 2 < at_threshold,
            f"MHT2 of the events beside the threshold {at_threshold}: {above}")

    s = always_settings()
    s.mht2_threshold[:4] = [0, 1, at_threshold, at_threshold + 1]
    for c in range(4):
        veto_cond(s.jet_mht_cond[c], c)
    set_items(s, [jet_mht_item(c, 0, True) for c in range(4)] + [jet_mht_item(c, 1, False) for c in range(4)])
    runs = Sessions(dut)
    n = LEAD_IN + (6 if LONG else 2) * len(patterns)
    result = await runs.run(s, cycling(patterns), n)
    seen = patterns_decided(result, len(patterns))
    require(sorted(seen) == list(range(len(patterns))), f"patterns decided {sorted(seen)}")
    got = records_by_bcid(runs.sc.tb)

    for index, exps in sorted(seen.items()):
        for exp in exps:
            require_listed(exp, patterns[index], f"pattern {index}")
            sm = exp.result.sums
            at_most = [bool(exp.result.fired >> (1 + c) & 1) for c in range(4)]
            at_least = [bool(exp.result.fired >> (5 + c) & 1) for c in range(4)]
            if index < 2:
                want_dphi = [2, 34] if index == 0 else [16, 20]
                require(sm.mht_x == sm.mht_y == 0 and sm.mht_phi == 0, f"pattern {index}: MHT not zero")
                require(sorted(sm.dphi_mht[:2]) == want_dphi, f"pattern {index}: dPhi {sm.dphi_mht[:2]}")
                veto_passes = index == 1
                require(at_most[0] == veto_passes and at_least[0] == (not veto_passes),
                        f"pattern {index}: threshold 0 gives at most {at_most[0]}, at least {at_least[0]}")
                require(not any(at_most[1:]) and not any(at_least[1:]),
                        f"pattern {index}: a term on a threshold above 0 holds")
            else:
                passes = [sm.mht2 >= t for t in s.mht2_threshold]
                require(at_most == passes and not any(at_least), f"pattern {index}: MHT2 {sm.mht2} against "
                        f"{s.mht2_threshold}: at most {at_most}, at least {at_least}")
            _, _, phi, _ = record_topo(got[exp.bcid])
            require(phi == sm.mht_phi, f"pattern {index}: record MHT_PHI {phi}, model {sm.mht_phi}")
        sm = exps[0].result.sums
        dut._log.info(f"pattern {index}: MHT ({sm.mht_x}, {sm.mht_y}) MHT2 {sm.mht2} MHT_PHI {sm.mht_phi} "
                      f"dPhi {sm.dphi_mht[:3]} MHT_PASS {sm.mht_pass:04b} counts {jet_mht_counts_of(exps[0])}, "
                      f"at most 0 {at_most}, at least 1 {at_least} ({len(exps)} events)")
    checks = RecordChecks(dut._log)
    check_records(runs, checks)


# DR20: MHT AT THE EDGES OF ITS COLUMN
PROBE_ROWS = (8, 16, 24, 32)
PROBE_OFFSETS = (4, -4, 5, -5)
PROBE_ETS = (40, 45, 50, 55)
RECOIL_ROWS = (46, 56)
RECOIL_ETS = range(300, 1000, 50)
EDGE_TARGET_DEG = (0.5, 4.9)   # angle inside the column, from its lower edge


def edge_event(column, inside_deg):
    """Probe jets 4 and 5 columns from MHT column `column` on both sides, and two recoil jets whose ET
    ratio puts the MHT at inside_deg from the lower edge of the column."""
    probes = [(row, (column + off) % N_PHI, et) for row, off, et in zip(PROBE_ROWS, PROBE_OFFSETS, PROBE_ETS)]
    target = math.radians(5.0 * column + inside_deg)
    best = None
    for et in range(300, ET_FULL):
        for other in RECOIL_ETS:
            jets = probes + [(RECOIL_ROWS[0], (column + 35) % N_PHI, et),
                             (RECOIL_ROWS[1], (column + 37) % N_PHI, other)]
            x, y = mht_components(jets)
            col, _ = float_column(x, y)
            if col != column:
                continue
            angle = math.atan2(y, x) % (2 * math.pi)
            miss = abs(angle - target)
            if best is None or miss < best[0]:
                best = (miss, jets, math.degrees(angle - column * COLUMN_RAD))
    assert best is not None, f"no recoil ET puts the MHT in column {column}"
    return best[1], best[2]


EDGE_COLUMNS = (0, 37, 70)


@cocotb.test()
async def test_topo_dr20_column_edges(dut):
    """DR20: a cut of dPhi 0 to 4 with the MHT 0.5 and 4.9 degrees into its column, in columns 0, 37 and 70
    (the probes wrap at 0 and 70), and a probe jet 4 and 5 columns away on each side: index 4 counts whatever
    the place of the MHT in its column, index 5 never does."""
    patterns = []
    places = []
    for column in EDGE_COLUMNS:
        for inside in EDGE_TARGET_DEG:
            jets, got_deg = edge_event(column, inside)
            patterns.append(jets)
            places.append((column, got_deg))
    s = jet_mht_settings()
    for c, row in enumerate(PROBE_ROWS):
        set_cond(s.jet_mht_cond[c], rows=(row, row), dphi=(0, 4))
    set_items(s, [jet_mht_item(c, 1, False) for c in range(4)] + [jet_mht_item(c, 0, True) for c in range(4)])
    runs = Sessions(dut)
    n = LEAD_IN + (4 if LONG else 1) * len(patterns) + 2
    result = await runs.run(s, cycling(patterns), n)
    seen = patterns_decided(result, len(patterns))
    require(sorted(seen) == list(range(len(patterns))), f"patterns decided {sorted(seen)}")
    for index, exps in sorted(seen.items()):
        column, inside = places[index]
        for exp in exps:
            require_listed(exp, patterns[index], f"pattern {index}")
            sm = exp.result.sums
            require(sm.mht_phi == column, f"pattern {index}: MHT_PHI {sm.mht_phi}, meant {column}")
            counts = jet_mht_counts_of(exp)
            want = [int(abs(off) <= 4) for off in PROBE_OFFSETS]
            require(list(counts) == want, f"pattern {index}: counts {counts}, probes at {PROBE_OFFSETS} give {want}")
            fired = [bool(exp.result.fired >> (1 + i) & 1) for i in range(8)]
            require(fired == [bool(w) for w in want] + [not w for w in want], f"pattern {index}: items {fired}")
        probe_angles = [abs(5.0 * off + 2.5 - inside) for off in PROBE_OFFSETS]
        dut._log.info(f"MHT column {column} at {inside:.3f} deg into it: probe jets at true angles "
                      f"{[f'{a:.1f}' for a in probe_angles]} deg, counted {list(jet_mht_counts_of(exps[0]))}")
    checks = RecordChecks(dut._log)
    check_records(runs, checks)


# LEAD, BOTH MODES AND PHI WRAP
# The leading jet and the third are beside the MHT, which the four jets of the recoil hold in column 1.
NEAR = [(4, 0, 1022), (12, 70, 995), (20, 3, 300), (28, 69, 200), (36, 5, 120), (44, 71, 60)]
RECOIL = [(8, 33, 1000), (16, 35, 990), (24, 37, 980), (32, 39, 970)]
FAR = [(40, 18, 280), (52, 54, 270)]
FEW = [(10, 36, 600), (30, 71, 90), (50, 3, 80)]
LEADS = ((0, 1, 4, 12), (15, 12, 13, 2))


def lead_patterns():
    return [NEAR + RECOIL + FAR, FEW]


def lead_items(s, counts_hint):
    """For each condition c, items that pin its count: at least k, at least k + 1, at most k and at most
    k - 1, k being the count of the first pattern."""
    terms = []
    for c, k in enumerate(counts_hint):
        terms += [jet_mht_item(c, k, False), jet_mht_item(c, min(k + 1, 15), False),
                  jet_mht_item(c, k, True), jet_mht_item(c, max(k - 1, 0), True)]
    set_items(s, terms)


def lead_counts(jets, lead, dphi_high):
    """Count of jets among the first `lead` of the list within dphi_high of the MHT column."""
    x, y = mht_components(jets)
    column = sums.mht_phi(x, y)
    ordered = sorted(jets, key=lambda j: (-j[2], j[0], j[1]))[:min(lead, 12)]
    return sum(1 for j in ordered if column_distance(j[1], column) <= dphi_high)


@cocotb.test()
async def test_topo_lead_modes_and_wrap(dut):
    """LEAD 0, 1, 4, 12 and 15 (and 13 and 2): counts of the jets within 6 columns of an MHT in column 0 or 1,
    with jets on both sides of the phi wrap, each pinned by items in both modes; an event of three jets shows
    that empty list entries (phi 0, next to the MHT) are never counted."""
    patterns = lead_patterns()
    first, second = [[lead_counts(patterns[0], lead, 6) for lead in leads] for leads in LEADS]
    require(len(set(first)) == 4, f"LEAD 0, 1, 4 and 12 give counts {first}, not all different")
    require(second[0] == second[1] == first[3], f"LEAD 15 and 12 give {second[:2]}, LEAD 12 before {first[3]}")
    runs = Sessions(dut)
    for leads in LEADS:
        s = jet_mht_settings()
        for c, lead in enumerate(leads):
            set_cond(s.jet_mht_cond[c], dphi=(0, 6), lead=lead)
        lead_items(s, [lead_counts(patterns[0], lead, 6) for lead in leads])
        n = LEAD_IN + (6 if LONG else 2) * len(patterns)
        result = await runs.run(s, cycling(patterns), n)
        seen = patterns_decided(result, len(patterns))
        require(sorted(seen) == [0, 1], f"patterns decided {sorted(seen)}")
        for index, exps in sorted(seen.items()):
            for exp in exps:
                require_listed(exp, patterns[index], f"pattern {index}")
                sm = exp.result.sums
                counts = list(jet_mht_counts_of(exp))
                want = [lead_counts(patterns[index], lead, 6) for lead in leads]
                require(counts == want, f"LEAD {leads} pattern {index}: model counts {counts}, the list gives {want}")
                near = [j.phi for j, d in zip(exp.result.jets, sm.dphi_mht) if j.valid and d <= 6]
                require(any(p > 60 for p in near) and any(p < 10 for p in near),
                        f"pattern {index}: jets near the MHT at phi {near}, not on both sides of the wrap")
                if index == 1:
                    require(sm.mht_phi <= 6 or sm.mht_phi >= 66, f"MHT_PHI {sm.mht_phi} too far from the empty entries")
            dut._log.info(f"LEAD {leads}, pattern {index}: MHT_PHI {exps[0].result.sums.mht_phi}, counts "
                          f"{list(jet_mht_counts_of(exps[0]))}, items {exps[0].result.fired:#010x}")
        checks = RecordChecks(dut._log)
        check_records(runs, checks)
