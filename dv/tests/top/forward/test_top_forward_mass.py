import cocotb
import numpy as np

from forward.forward_bench import (ACCURACY, Accuracy, Sessions, Towers, always_settings, forward_random_towers,
                                   patterns_decided, records_by_bcid, require, sent)
from vymodel import mass
from vymodel.calib import et_bin
from vymodel.geometry import ETA_POS, N_ROWS
from vytb.scenario import LONG, menu_settings, seed, spread_skews
from vytb.top import LaneFrame

LEAD_IN = 8
JET_ET_FULL = 0xFFFF
LUT = 0x4000


def lut_addr(eta_bin, bin_index, k):
    return LUT + 256 * eta_bin + 8 * bin_index + 4 * k


def set_items(s, terms, first=1):
    for item, fields in zip(s.item[first:], terms):
        for name, value in fields.items():
            setattr(item, name, value)


# SATURATED AND LARGEST PAIRS AT dEta 95
RAW_TOP = 600      # raw ET calibrated to exactly 65,535
TOP_CODE = mass.m2_code(JET_ET_FULL, JET_ET_FULL, 95, 36)


def top_entry(raw):
    """LUT multiplier and offset that take raw to 65,535 without saturating."""
    mult = (JET_ET_FULL << 10) // raw
    offset = JET_ET_FULL - ((raw * mult) >> 10)
    assert 0 <= offset < 1 << 15
    return mult, offset


def edge_pair_towers():
    t = Towers()
    t.put(0, 18, 1023, sat=True).put(63, 54, 1023, sat=True)      # saturated pair
    t.put(0, 0, RAW_TOP).put(63, 36, RAW_TOP)                     # 65,535 each, dPhi 36
    t.put(0, 45, 300).put(63, 9, 200)
    return t


@cocotb.test()
async def test_dEta95_saturated_and_largest(dut):
    """A saturated pair in rows 0 and 63 gives all ones; unsaturated pairs at dEta 95, the largest
    reachable m2 among them, are within 2^-11 of float64 at the row centres."""
    runs = Sessions(dut)
    s = always_settings()
    s.window[0].m2_low = s.window[0].m2_high = TOP_CODE
    s.window[1].m2_low = mass.CODE_SATURATED
    s.window[2].deta_low = 95
    set_items(s, [dict(use_mass=1, win_sel=w, win_min=1) for w in range(3)])
    mult, offset = top_entry(RAW_TOP)
    bins = (s.calib_bin[0], s.calib_bin[N_ROWS - 1])

    async def program_lut(tb):
        for eta_bin in bins:
            await tb.write(lut_addr(eta_bin, et_bin(RAW_TOP), 0), mult)
            await tb.write(lut_addr(eta_bin, et_bin(RAW_TOP), 1), offset)

    def with_lut(model):
        for eta_bin in bins:
            model.backend.lut.set(eta_bin, et_bin(RAW_TOP), mult, offset)

    words = edge_pair_towers().words()
    result = await runs.run(s, lambda k: words, LEAD_IN + (6 if LONG else 2), setup=program_lut,
                            prepare_model=with_lut)
    require(sent(result), "no event decided")
    accuracy = Accuracy(dut._log, 1)
    got = records_by_bcid(runs.sc.tb)
    for exp in sent(result):
        jets = exp.result.jets
        masses = exp.result.masses
        by_pos = {(j.row, j.phi): j for j in jets if j.valid}
        require(by_pos[(0, 18)].sat and by_pos[(63, 54)].sat, "saturated jets not flagged")
        require(by_pos[(0, 0)].et == JET_ET_FULL and not by_pos[(0, 0)].sat, f"top jet {by_pos[(0, 0)]}")
        codes = {}
        for p, (i, j) in enumerate(mass.PAIRS):
            if not (jets[i].valid and jets[j].valid):
                continue
            codes[frozenset(((jets[i].row, jets[i].phi), (jets[j].row, jets[j].phi)))] = (masses.deta[p],
                                                                                          masses.code[p])
        sat_pair = codes[frozenset(((0, 18), (63, 54)))]
        top_pair = codes[frozenset(((0, 0), (63, 36)))]
        require(sat_pair == (95, mass.CODE_SATURATED), f"saturated pair {sat_pair}")
        require(top_pair == (95, TOP_CODE) and TOP_CODE != mass.CODE_SATURATED, f"largest pair {top_pair}")
        reference = mass.m2_float_rows(JET_ET_FULL, JET_ET_FULL, 0, N_ROWS - 1, 36)
        error = abs(mass.decode(TOP_CODE) - reference) / reference
        assert error <= ACCURACY, f"largest m2 code {TOP_CODE:#08x} is {error:.3e} from float64"
        require(masses.win_count[:3] == [1, 9, 9], f"window counts {masses.win_count[:3]}")
        require(len(by_pos) == 6, f"listed jets {sorted(by_pos)}")
        accuracy.record(got[exp.bcid])
    accuracy.report()
    require(95 in accuracy.detas and accuracy.pairs >= 4, "no unsaturated dEta 95 pair measured")
    assert not accuracy.errors, accuracy.errors[:5]


# dEta CUTS OF THE MASS WINDOWS
DETA_PATTERNS = [
    [(0, 0), (4, 10), (3, 20), (59, 30), (60, 40), (63, 50), (30, 60), (30, 70)],
    [(1, 0), (2, 20), (61, 40), (62, 60), (33, 30)],
]
DETA_WINDOWS = [(0, 0), (2, 2), (18, 18), (20, 20), (95, 95), (94, 95), (1, 6), (19, 21)]


def deta_towers(jets):
    t = Towers()
    for n, (row, phi) in enumerate(jets):
        t.put(row, phi, 120 + 7 * n)
    return t


def window_counts(jets, windows):
    """Pairs per dEta range from the row positions."""
    detas = [abs(ETA_POS[a[0]] - ETA_POS[b[0]]) for n, a in enumerate(jets) for b in jets[n + 1:]]
    return [sum(low <= d <= high for d in detas) for low, high in windows]


@cocotb.test()
async def test_window_deta_cuts(dut):
    """Window dEta cuts at 0, at the forward boundary values 2, 18 and 20, and at 95."""
    runs = Sessions(dut)
    s = always_settings()
    for win, (low, high) in zip(s.window, DETA_WINDOWS):
        win.deta_low, win.deta_high = low, high
    set_items(s, [dict(use_mass=1, win_sel=w, win_min=1) for w in range(8)])
    s.item[9].use_mass, s.item[9].win_sel, s.item[9].win_min = 1, 6, 2
    words = [deta_towers(j).words() for j in DETA_PATTERNS]
    n = LEAD_IN + (8 if LONG else 2) * len(words)
    result = await runs.run(s, lambda k: words[k % len(words)], n)
    seen = patterns_decided(result, len(words))
    require(sorted(seen) == [0, 1], f"patterns decided {sorted(seen)}")
    for index, exps in seen.items():
        want = window_counts(DETA_PATTERNS[index], DETA_WINDOWS)
        for exp in exps:
            require(sum(j.valid for j in exp.result.jets) == len(DETA_PATTERNS[index]), "a jet was not listed")
            assert exp.result.masses.win_count == want, \
                f"pattern {index}: model window counts {exp.result.masses.win_count}, row positions give {want}"
        dut._log.info(f"pattern {index}: window counts {want}, items {hex(exps[0].result.fired)}")
    require(all(window_counts(DETA_PATTERNS[0], DETA_WINDOWS)[:6]), "a boundary window counted nothing")


# RANDOM FORWARD OCCUPANCY
def random_settings(rng):
    s = menu_settings(rng)
    s.seed_threshold = int(rng.integers(10, 40))
    s.window[1].deta_low = int(rng.integers(0, 20))
    s.window[1].deta_high = int(rng.integers(40, 96))
    s.window[2].m2_low = mass.m2_code(200, 200, 60, 0)
    s.window[2].deta_low = 60
    s.item[9].use_mass, s.item[9].win_sel, s.item[9].win_min = 1, 2, 1
    s.jet_cond[2].eta_max = 3
    s.item[10].use_jet, s.item[10].jet_sel, s.item[10].jet_min = 1, 2, 1
    return s


def lowest_mass_threshold(s):
    used = {item.win_sel for item in s.item if item.use_mass}
    return max(1, min(s.window[w].m2_low for w in used))


@cocotb.test()
async def test_random_forward_masses(dut):
    """Random events with forward occupancy: every decision and record against the model, and m2 of every
    valid unsaturated pair above the lowest mass threshold against float64 at the row centres."""
    n = 260 if LONG else 14
    runs = Sessions(dut, backpressure=0.2, budget=4000 + 81 * (n + 30))
    rng = np.random.default_rng(seed() * 7919 + 3)
    s = random_settings(rng)
    skews = spread_skews(rng)
    result = await runs.run(s, lambda k: forward_random_towers(rng, sat_rate=0.0005), n,
                            lane_frame=lambda k, lane: LaneFrame(skew=skews[lane]), run_phase=int(rng.integers(0, 81)))
    accuracy = Accuracy(dut._log, lowest_mass_threshold(s))
    for _, words in runs.sc.tb.records:
        accuracy.record(words)
    accuracy.report()
    forward = sum(1 for exp in sent(result) for j in exp.result.jets if j.valid and (j.row < 4 or j.row > 59))
    dut._log.info(f"{len(result.expected)} events, {forward} forward jets listed")
    require(forward > 0 and accuracy.forward_pairs > 0, "no forward jet or pair measured")
    assert not accuracy.errors, accuracy.errors[:5]
