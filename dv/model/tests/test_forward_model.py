import math
import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import clusters, convert, frames, geometry, hotmon, jets, link, mass, regs, spy, towers  # noqa: E402
from vymodel.backend import Backend  # noqa: E402
from vymodel.menu import Menu  # noqa: E402
from vymodel.settings import GLOBAL_BUCKET, Settings  # noqa: E402
from vymodel.sort import Jet, calibrated_jets, jet_list  # noqa: E402
from vymodel.sums import energy_sums  # noqa: E402
from vymodel.throttle import Throttle  # noqa: E402
from vymodel.types import EventFront  # noqa: E402

N_ROWS = geometry.N_ROWS
N_PHI = geometry.N_PHI
FIRST = geometry.ROW_CENTRAL_FIRST
LAST = geometry.ROW_CENTRAL_LAST
FORWARD = [r for r in range(N_ROWS) if geometry.is_forward(r)]
V11 = convert.V11_ROWS              # central rows, the whole version 1.1 grid
V11_LAST = V11 - 1

# Row widths in units of 0.087 from the lower outer edge: the forward rows are
# 9, 7, 5 and 3 units going inwards, the central rows one unit.
ROW_WIDTHS = [9, 7, 5, 3] + [1] * geometry.N_CENTRAL_ROWS + [3, 5, 7, 9]


def blank():
    return np.zeros((N_ROWS, N_PHI), dtype=np.int64)


# GEOMETRY
def test_row_positions_from_widths():
    edges = np.concatenate([[0], np.cumsum(ROW_WIDTHS)])
    assert edges[-1] == 2 * 52
    for row in range(N_ROWS):
        centre = (edges[row] + edges[row + 1]) / 2
        assert geometry.eta_position(row) == centre - 0.5, row
        assert math.isclose(geometry.row_eta(row), 0.087 * (centre - 52), abs_tol=1e-12)
        assert math.isclose(geometry.row_eta(row), -geometry.row_eta(N_ROWS - 1 - row), abs_tol=1e-12)
    assert geometry.ETA_POS[:4] == [4, 12, 18, 22] and geometry.ETA_POS[60:] == [81, 85, 91, 99]
    assert FORWARD == [0, 1, 2, 3, 60, 61, 62, 63]
    assert geometry.central_rows() == list(range(4, 60))


def test_deta_of_every_row_pair():
    for a in range(N_ROWS):
        for b in range(N_ROWS):
            deta = mass.delta_eta(a, b)
            assert deta == abs(geometry.ETA_POS[a] - geometry.ETA_POS[b]) == mass.delta_eta(b, a)
            assert 0 <= deta <= 95 and deta < (1 << geometry.DETA_W)
            if FIRST <= a <= LAST and FIRST <= b <= LAST:
                assert deta == abs(a - b)
            if a != b:
                assert deta > 0
    assert mass.delta_eta(0, 63) == 95 and mass.delta_eta(3, 60) == 59 and mass.delta_eta(3, 4) == 2


# FRAMES AND LINK TIMING
PHASE0 = 10_000
BCID = 700
SLOT = 3


def lane_frame_beats(start, raw=None, lane=0, drop_last=False, words=None):
    raw = blank() if raw is None else raw
    words = frames.make_frame(raw, lane, BCID, SLOT) if words is None else words
    beats = [(start + i, w, i == len(words) - 1 and not drop_last) for i, w in enumerate(words)]
    return beats


def verdict_of(beats):
    return link.lane_verdict(link.parse_lane(0, beats), PHASE0, BCID, SLOT, True)


def test_frame_layout():
    raw = frames.random_towers(np.random.default_rng(2))
    words = frames.make_frame(raw, 7, BCID, SLOT)
    assert len(words) == frames.FRAME_WORDS == 66 and frames.TRAILER_WORD == 65
    data = b"".join(w.to_bytes(4, "little") for w in words[:65])
    assert len(data) == 260 and words[65] == frames.frame_crc(words[:65])
    assert words[1 + 63] == int(raw[63, 14]) | (int(raw[63, 15]) << 16)
    parsed = link.parse_lane(7, lane_frame_beats(0, raw, 7))
    assert len(parsed) == 1 and parsed[0].complete and parsed[0].crc_ok and not parsed[0].length_error


def test_length_errors_at_the_new_trailer():
    words = frames.make_frame(blank(), 0, BCID, SLOT)
    # tlast on word 64
    short = link.parse_lane(0, lane_frame_beats(PHASE0, words=words[:65]))
    assert short[0].length_error and not short[0].complete
    assert verdict_of(lane_frame_beats(PHASE0, words=words[:65])) == towers.LENGTH
    # word 65 without tlast, then the discard runs to the next tlast
    beats = lane_frame_beats(PHASE0, drop_last=True) + lane_frame_beats(PHASE0 + 81)
    parsed = link.parse_lane(0, beats)
    assert len(parsed) == 1 and parsed[0].length_error and parsed[0].end_clock == PHASE0 + 65
    assert verdict_of(beats) == towers.LENGTH
    # tlast on word 65 is a complete frame
    assert verdict_of(lane_frame_beats(PHASE0)) == towers.GOOD


@pytest.mark.parametrize("offset, verdict", [
    (-7, towers.LATE), (-6, towers.GOOD), (-3, towers.GOOD), (-2, towers.GOOD), (0, towers.GOOD),
    (4, towers.GOOD), (5, towers.GOOD), (6, towers.GOOD), (7, towers.LATE)])
def test_skew_and_jitter_limits(offset, verdict):
    assert verdict_of(lane_frame_beats(PHASE0 + offset)) == verdict


def test_timebase_constants():
    assert link.SKEW_MAX == 4 and link.JITTER_MAX == 2 and link.LOCK_SPAN == 6
    assert link.ON_TIME_EARLY == 6 and link.ON_TIME_LATE == 6 and link.PERIOD_LEAD == 4
    assert link.PHASE_ROW0_DUE == 9 and link.COMPLETE_BY == 71
    assert link.PHASE_VERDICT == 74 and link.PHASE_RELEASE == 75 and link.PHASE_LAST_RELEASE == 138
    assert link.PHASE_RHO == 82 and link.PHASE_DECISION == 181 and link.LATENCY_AT_LOCK == 116
    assert link.LATENCY_L_MIN == 114 and link.LATENCY_L_MAX == 120
    assert link.PHASE_TRAILER == 65
    # row r due at 9 + r: a lane 6 clocks late brings row 63 at phase 70, pushed at 72
    frame = link.parse_lane(0, lane_frame_beats(PHASE0 + 6))[0]
    assert frame.row_clock(63) + link.RX_DELAY == PHASE0 + link.PHASE_ROW0_DUE + 63
    assert frame.end_clock == PHASE0 + 71


def test_trailer_after_phase_71_is_late():
    words = frames.make_frame(blank(), 0, BCID, SLOT)
    beats = [(PHASE0 + i + (1 if i == 65 else 0), w, i == 65) for i, w in enumerate(words)]
    beats_late = [(PHASE0 + 6 + i + (1 if i == 65 else 0), w, i == 65) for i, w in enumerate(words)]
    assert verdict_of(beats) == towers.GOOD
    assert verdict_of(beats_late) == towers.LATE


def test_lock_skew_limit():
    """Lanes 0 to 17 send at skew 0 and lanes 18 to 35 at skew 7: two candidates of 18, no majority.
    At skew 6 the lanes form one candidate of 36."""
    def beats_at(skew_b):
        out = [[] for _ in range(geometry.N_LANES)]
        for k in range(8):
            for lane in range(geometry.N_LANES):
                words = frames.make_frame(blank(), lane, (BCID + 9 * k) % 3564, SLOT)
                start = 2000 + 81 * k + (skew_b if lane >= 18 else 0)
                out[lane] += [(start + i, w, i == 65) for i, w in enumerate(words)]
        return link.parse_lanes(out)
    q0 = 2000 - 40
    split = link.predict_lock(beats_at(7), q0, SLOT, link.ALL_LANES)
    assert not split.locked and split.count == 18
    joined = link.predict_lock(beats_at(6), q0, SLOT, link.ALL_LANES)
    assert joined.locked and joined.count == 36


# TOWERS
def test_conditioning_and_zero_suppression_over_every_tower():
    raw = frames.fix_parity(np.full((N_ROWS, N_PHI), 600))
    none = np.zeros((N_ROWS, N_PHI), dtype=bool)
    cond = towers.condition(raw, [0] * 36, none, none, False, [256] * N_ROWS, 0)
    assert cond.zs_count == 4608 and cond.zs_count < (1 << 13)
    # forward rows take their own scale, parity and mask rules
    scale = [256] * N_ROWS
    scale[0], scale[63] = 128, 512
    raw[1, 5] ^= frames.PARITY_BIT
    manual = none.copy()
    manual[62, 70] = True
    cond = towers.condition(raw, [0] * 36, manual, none, False, scale, 599)
    assert (cond.et[0] == 300).all() and (cond.et[63] == 1022).all()
    assert cond.et[1, 5] == 0 and cond.et[62, 70] == 0 and cond.parity_errors == 1
    assert cond.zs_count == 4608 - N_PHI - 2


def test_hot_monitor_forward_rows():
    hot = {"hot_enable": 1, "hot_threshold": 1000, "hot_rise": 64, "hot_fall": 1,
           "hot_mask_level": 128, "hot_release_level": 64}
    raw = blank()
    raw[63, 71] = frames.make_tower(1000)
    raw[0, 0] = frames.make_tower(1000)
    mon = hotmon.HotMonitor()
    for _ in range(2):
        mon.update(raw, [0] * 36, hot)
    assert mon.mask[63, 71] and mon.mask[0, 0] and mon.mask.sum() == 2


# SEED-ROW RANGE
def lone_jets(rows, seed_row_min=0, seed_row_max=None, value=50):
    et = blank()
    for k, row in enumerate(rows):
        et[row, 10 * k] = value
    found = jets.find_jets(et, np.zeros_like(et), 1, seed_row_min, seed_row_max)
    return [c.row for c in found.candidates]


def test_seed_row_range_reset_covers_every_row():
    s = Settings()
    assert (s.seed_row_min, s.seed_row_max) == (0, 63)
    rows = [0, 3, 4, 30, 59, 60, 63]
    assert lone_jets(rows) == rows
    et = blank()
    for k, row in enumerate(rows):
        et[row, 10 * k] = 50
    assert [c.row for c in jets.find_jets_settings(et, np.zeros_like(et), s).candidates] == rows


def test_seed_row_range_single_row_and_empty():
    rows = [0, 3, 4, 30, 59, 60, 63]
    for row in rows:
        assert lone_jets(rows, row, row) == [row]
    assert lone_jets(rows, 5, 5) == []
    assert lone_jets(rows, 31, 30) == [] and lone_jets(rows, 63, 0) == []


def test_seed_row_range_boundaries():
    rows = [2, 3, 4, 5, 58, 59, 60, 61]
    assert lone_jets(rows, 4, 59) == [4, 5, 58, 59]
    assert lone_jets(rows, 3, 60) == [3, 4, 5, 58, 59, 60]
    assert lone_jets(rows, 5, 58) == [5, 58]


def test_rows_outside_the_range_stay_neighbours_and_count():
    # a forward tower higher than a central one in its 9x9 takes away its local maximum
    et = blank()
    et[6, 20] = 40
    et[2, 22] = 41
    found = jets.find_jets(et, np.zeros_like(et), 1, 4, 59)
    assert found.candidates == [] and found.local_max[2, 22] and not found.local_max[6, 20]
    # a lower forward tower enters the sum and the strips of a central jet
    et = blank()
    et[6, 20] = 40
    et[2, 20] = 7        # inside the 9x9 of (6, 20)
    et[0, 20] = 5        # bottom strip of (6, 20)
    et[63, 5] = 9        # far away, its own candidate outside the range
    found = jets.find_jets(et, np.zeros_like(et), 1, 4, 59)
    assert [(c.row, c.phi, c.et) for c in found.candidates] == [(6, 20, 47)]
    assert found.sum[6, 20] == 47 and found.bottom[6, 20] == 5
    full = jets.find_jets(et, np.zeros_like(et), 1)
    assert [(c.row, c.phi) for c in full.candidates] == [(6, 20), (63, 5)]


def test_seed_row_range_bounds_the_list_before_sorting():
    # thirteen forward jets above one central jet: the range keeps the central one in the list
    et = blank()
    for k in range(13):
        et[0 if k < 7 else 63, 10 * (k % 7)] = 500
    et[30, 40] = 20
    s = Settings()
    lut = Backend().lut
    listed = jet_list(calibrated_jets(jets.find_jets_settings(et, np.zeros_like(et), s).candidates, s, lut))
    assert all(j.row in (0, 63) for j in listed)
    s.seed_row_min, s.seed_row_max = 4, 59
    listed = jet_list(calibrated_jets(jets.find_jets_settings(et, np.zeros_like(et), s).candidates, s, lut))
    assert [(j.row, j.phi, j.et) for j in listed if j.valid] == [(30, 40, 20)]


# CANDIDATES
def find(et, **kwargs):
    et = np.asarray(et, dtype=np.int64)
    return clusters.find_candidates(et, et == 1023, np.ones(et.shape, dtype=bool), Settings().calib_bin,
                                    0, 0, clusters.full_table(), clusters.full_table(), **kwargs)


def test_forward_seeds_refused():
    et = blank()
    for k, row in enumerate(FORWARD):
        et[row, 8 * k] = 30 + k
    event = find(et)
    assert (event.eg_found, event.tau_found) == (0, 0)
    assert event.eg_list == [None] * 12 and event.tau_list == [None] * 12
    assert all(c is None for row in event.eg_slots + event.tau_slots for c in row)
    assert clusters.seeds(et)[FORWARD].sum() == len(FORWARD)


def test_forward_towers_are_neighbours_and_count_in_sums():
    et = blank()
    et[4, 10] = 50        # central seed beside forward row 3
    et[3, 10] = 20        # edge neighbour in a forward row
    et[2, 12] = 6         # in its 5x5 and 3x3 of nothing, 9x9 yes
    et[3, 30] = 60        # forward tower above a central tower: takes the seed
    et[4, 31] = 59
    et[59, 50] = 40
    et[60, 50] = 40       # equal later neighbour in a forward row keeps the seed
    et[61, 51] = 11
    event = find(et)
    eg = {(c.row, c.phi): c for c in event.eg_candidates}
    tau = {(c.row, c.phi): c for c in event.tau_candidates}
    assert set(eg) == set(tau) == {(4, 10), (59, 50)}
    assert (event.eg_found, event.tau_found) == (2, 2)
    assert eg[(4, 10)].et == 70 and eg[(4, 10)].iso_sum == 6
    assert tau[(4, 10)].et == 70 and tau[(4, 10)].iso_sum == 6
    assert eg[(59, 50)].et == 80 and eg[(59, 50)].iso_sum == 11
    assert tau[(59, 50)].et == 80 and tau[(59, 50)].iso_sum == 11


# PAIR MASSES
def test_cosh_table_all_entries():
    import mpmath
    mpmath.mp.prec = 200
    assert len(mass.COSH_A26) == 96 and mass.COSH_A26[0] == 0
    for d in range(1, 96):
        a = mpmath.cosh(mpmath.mpf("0.087") * d) - 1
        e = int(mpmath.floor(mpmath.log(a * 2**26, 2))) - 17
        m = min(int(mpmath.floor(a * mpmath.mpf(2) ** (26 - e) + mpmath.mpf("0.5"))), (1 << 18) - 1)
        assert mass.COSH_A26[d] == m << e, d
        m_a, e_a = mass.cosh_fields(d)
        assert (m_a, e_a) == (m, e) and 0 <= e_a <= 19 and (1 << 17) <= m_a < (1 << 18)
        # within the rounding: half a mantissa step, or the clamp
        exact = float(a * 2**26)
        assert abs(mass.COSH_A26[d] - exact) <= 2.0 ** (e_a - 1) * (1 + 1e-9) or m == (1 << 18) - 1
        assert abs(mass.COSH_A26[d] / 2.0**26 - (np.cosh(0.087 * d) - 1)) <= 2.0**-17 * (np.cosh(0.087 * d) - 1)
    assert mass.cosh_fields(95)[1] == 19
    assert max(mass.COSH_A26) + (max(mass.COS_B16) << 10) < (1 << 38)
    assert abs(np.cosh(0.087 * 95) - 1 - 1942) < 1


# The factor of two jets 5 phi apart, 1 - cos(25 deg) = 0.09369, which the
# specification rounds to 0.0937.
THRESHOLD_FACTOR = mass.factor_float(0, 5)
ET_SWEEP = [1, 2, 3, 7, 100, 255, 1023, 4097, 30000, 65534, 65535]


def test_m2_every_deta_and_dphi_within_2_11():
    rng = random.Random(13)
    worst = 0.0
    checked = 0
    for deta in range(96):
        for dphi in range(37):
            if mass.factor_float(deta, dphi) < THRESHOLD_FACTOR:
                continue
            pairs = [(a, b) for a in ET_SWEEP for b in ET_SWEEP if a <= b]
            pairs += [(rng.randint(1, 0xFFFF), rng.randint(1, 0xFFFF)) for _ in range(10)]
            for a, b in pairs:
                code = mass.m2_code(a, b, deta, dphi)
                ref = mass.m2_float(a, b, deta, dphi)
                assert code != mass.CODE_SATURATED, (a, b, deta, dphi)
                worst = max(worst, abs(mass.decode(code) - ref) / ref)
                checked += 1
    assert checked > 3000
    assert worst < 2.0**-11, worst


def test_m2_every_row_pair_against_row_centres():
    worst = 0.0
    for a in range(N_ROWS):
        for b in range(a, N_ROWS):
            for dphi in (0, 1, 4, 5, 17, 36):
                deta = mass.delta_eta(a, b)
                if mass.factor_float(deta, dphi) < THRESHOLD_FACTOR:
                    continue
                for ets in ((65535, 65535), (1, 1), (300, 12345)):
                    ref = mass.m2_float_rows(*ets, a, b, dphi)
                    got = mass.decode(mass.m2_code(*ets, deta, dphi))
                    worst = max(worst, abs(got - ref) / ref)
                    ja, jb = Jet(1, 0, a, 0, ets[0]), Jet(1, 0, b, dphi, ets[1])
                    assert mass.relative_error(ja, jb) == abs(got - ref) / ref
    assert worst < 2.0**-11, worst


def test_m2_largest_unsaturated_value():
    code = mass.m2_code(65535, 65535, 95, 36)
    ref = mass.m2_float(65535, 65535, 95, 36)
    assert abs(ref - 1.67e13) < 0.01e13
    assert code != mass.CODE_SATURATED and code >> 18 <= 62
    assert abs(mass.decode(code) - ref) / ref < 2.0**-11
    assert mass.m2_code(65535, 65535, 95, 36) == max(mass.m2_code(65535, 65535, d, p)
                                                      for d in range(96) for p in range(37))


def test_pair_masses_forward_jets_and_windows():
    s = Settings()
    assert [(w.deta_low, w.deta_high) for w in s.window] == [(0, 95)] * 8
    s.window[1].deta_low, s.window[1].deta_high = 60, 94
    s.window[2].deta_low = 95
    jets_ = [Jet(1, 0, 0, 0, 500), Jet(1, 0, 63, 36, 400), Jet(1, 0, 4, 3, 300), Jet(1, 1, 60, 71, 50)] \
        + [Jet()] * 8
    out = mass.pair_masses(jets_, s)
    want = {(0, 1): 95, (0, 2): 20, (0, 3): 77, (1, 2): 75, (1, 3): 18, (2, 3): 57}
    for pair, deta in want.items():
        assert out.deta[mass.PAIRS.index(pair)] == deta
    assert out.code[mass.PAIRS.index((0, 1))] == mass.m2_code(500, 400, 95, 36)
    assert out.code[mass.PAIRS.index((2, 3))] == mass.CODE_SATURATED
    assert out.win_count[0] == 6 and out.win_count[1] == 2 and out.win_count[2] == 1
    assert out.deta[mass.PAIRS.index((3, 4))] == 0 and out.code[mass.PAIRS.index((3, 4))] == 0


# RECORD
def test_record_format_and_pair_deta_field():
    s = Settings()
    jets_ = [Jet(1, 0, 0, 0, 500), Jet(1, 0, 63, 36, 400)] + [Jet()] * 10
    back = Backend()
    front = EventFront(bcid=1, event_num=2, quality_flags=0, quality_lanes=0, zs_count=0)
    words = back.decide(front, jets_, s, busy=False).record()
    assert (words[0] >> 20) & 0xF == 4
    assert (words[14] >> 24) & 0x7F == 95 and (words[14] >> 31) & 1 == 0
    assert words[14] & 0xFFFFFF == mass.m2_code(500, 400, 95, 36)
    assert words[2] & 0xFFFFFFFF == (1 << 31) | (0 << 24) | 500
    assert (words[2] >> 32) == (1 << 31) | (63 << 24) | (36 << 16) | 400


# THROTTLE
def test_configuration_error_rule_4608():
    s = Settings()
    s.cost_base, s.cost_per_tower = 1000, 3
    cost = 1000 + 3 * 4608
    assert s.max_cost() == cost
    for b in s.bucket:
        b.credit, b.depth = 12, cost - 1 + 12
    assert s.cfg_error() == 0
    s.bucket[5].depth -= 1
    s.bucket[GLOBAL_BUCKET].depth -= 1
    assert s.cfg_error() == (1 << 5) | (1 << GLOBAL_BUCKET)
    s.cost_per_tower = 255
    s.cost_base = 65535
    assert s.max_cost() == 65535 + 255 * 4608 < (1 << 21)
    assert s.cfg_error() == (1 << 33) - 1
    assert Settings().cfg_error() == 0


# SPY BUFFER
def test_spy_address_map():
    assert spy.WORDS == 8192 == regs.SPY_WORDS and regs.CONTROL_REGS[regs.SPY_ADDR][2] == 0x1FFF
    assert spy.VERDICT_BASE == 4096 and spy.TAG == 4100 and spy.USED_WORDS == 4101
    assert spy.describe_addr(0) == ("row", 0, 0)
    assert spy.describe_addr(64 * 63 + 35) == ("row", 63, 35)
    assert spy.describe_addr(64 * 63 + 36) == ("zero",)
    assert [spy.describe_addr(4096 + k) for k in range(4)] == [("verdicts", k) for k in range(4)]
    assert spy.describe_addr(4100) == ("tag",)
    assert spy.describe_addr(4101) == spy.describe_addr(8191) == ("zero",)
    assert spy.next_addr(8191) == 0 and spy.next_addr(4100) == 4101
    raw = np.full((N_ROWS, N_PHI), 0x1111, dtype=np.uint16)
    raw[63, 71] = 0xBEEF
    verdicts = [towers.GOOD] * 36
    verdicts[35] = towers.LATE
    verdicts[0] = towers.HEADER
    image = spy.capture_image(raw, verdicts, 77, 99)
    for addr, word in enumerate(image):
        kind = spy.describe_addr(addr)
        if kind[0] == "row":
            lane_good = verdicts[kind[2]] == towers.GOOD
            want = (int(raw[kind[1], 2 * kind[2]]) | int(raw[kind[1], 2 * kind[2] + 1]) << 16) if lane_good else 0
            assert word == want, addr
        elif kind[0] == "verdicts":
            assert word == spy.verdict_word(verdicts, kind[1])
        elif kind[0] == "tag":
            assert word == 77 | 99 << 16
        else:
            assert word == 0, addr
    assert image[4096] == towers.HEADER and image[4099] == towers.LATE << 15


# VERSION 1.1 SETTINGS
def test_v11_settings_conversion_fields():
    old = convert.v11_default()
    old.eta_scale = [300 + k for k in range(V11)]
    old.calib_bin = [k % 16 for k in range(V11)]
    old.ht_eta_min, old.ht_eta_max = 3, 50
    old.jet_cond[2].eta_min, old.jet_cond[2].eta_max = 0, V11_LAST
    old.eg_cond[1].eta_min, old.eg_cond[1].eta_max = 10, 20
    old.tau_cond[7].eta_min = V11_LAST
    old.window[3].deta_low, old.window[3].deta_high = 5, 40
    old.seed_threshold = 9
    old.item[4].use_mass, old.item[4].win_sel = 1, 3
    new = convert.settings_from_v11(old)
    assert Settings.unpack(new.pack()) == new
    assert new.eta_scale[4:60] == old.eta_scale and new.calib_bin[4:60] == old.calib_bin
    assert new.eta_scale[:4] + new.eta_scale[60:] == [256] * 8
    assert new.calib_bin[:4] + new.calib_bin[60:] == [0] * 4 + [15] * 4
    assert (new.ht_eta_min, new.ht_eta_max) == (7, 54)
    assert (new.jet_cond[2].eta_min, new.jet_cond[2].eta_max) == (4, 59)
    assert (new.jet_cond[0].eta_min, new.jet_cond[0].eta_max) == (4, 59)
    assert (new.eg_cond[1].eta_min, new.eg_cond[1].eta_max) == (14, 24)
    assert (new.tau_cond[7].eta_min, new.tau_cond[7].eta_max) == (59, 59)
    assert (new.window[3].deta_low, new.window[3].deta_high) == (5, 40)
    assert (new.window[0].deta_low, new.window[0].deta_high) == (0, V11_LAST)
    assert (new.seed_row_min, new.seed_row_max) == (4, 59)
    assert new.seed_threshold == 9 and new.item[4] == old.item[4]
    given = convert.settings_from_v11(old, forward_eta_scale=list(range(1, 9)), forward_calib_bin=[7] * 8)
    assert given.eta_scale[:4] == [1, 2, 3, 4] and given.eta_scale[60:] == [5, 6, 7, 8]
    assert given.calib_bin[:4] + given.calib_bin[60:] == [7] * 8
    # addresses
    assert convert.window_addr_from_v11(0x2000 + 16 * V11_LAST + 8) == regs.mask_addr(59, 2)
    assert convert.window_addr_from_v11(0x8000 + 512 * 0 + 4 * 71) == regs.hot_addr(4, 71)
    assert convert.staging_addr_from_v11(0x1000 + 4 * V11_LAST) == regs.eta_scale(59)
    assert convert.staging_addr_from_v11(0x1100) == regs.calib_bin(4)
    assert convert.staging_addr_from_v11(0x1224) == 0x1224
    with pytest.raises(ValueError):
        convert.window_addr_from_v11(0x2000 + 16 * V11)


def test_v11_towers_renumbered():
    old = np.arange(V11 * N_PHI).reshape(V11, N_PHI)
    new = convert.towers_from_v11(old)
    assert new.shape == (64, 72) and (new[4:60] == old).all()
    assert not new[:4].any() and not new[60:].any()
    assert convert.towers_from_v11(old.astype(bool)).dtype == bool


def v11_decisions(raw_v11, old, events):
    """Version 1.1 results of central events on the version 1.1 grid, from the model steps that take
    any row count, with dEta the row difference of the version 1.1 rows."""
    none = np.zeros((V11, N_PHI), dtype=bool)
    out = []
    menu = Menu()
    throttle = Throttle()
    lut = Backend().lut
    for raw in raw_v11[:events]:
        cond = towers.condition_settings(raw, [0] * 36, none, none, old)
        found = jets.find_jets(cond.et, cond.sat, old.seed_threshold)
        listed = jet_list(calibrated_jets(found.candidates, old, lut))
        event = clusters.find_candidates(cond.et, cond.sat, cond.em, old.calib_bin, old.eg_seed_threshold,
                                         old.tau_seed_threshold, clusters.full_table(), clusters.full_table())
        sums = energy_sums(listed, old)
        masses = mass.Masses()
        valid = []
        for p, (i, j) in enumerate(mass.PAIRS):
            a, b = listed[i], listed[j]
            if a.valid and b.valid:
                valid.append(p)
                masses.deta[p] = abs(a.row - b.row)
                masses.code[p] = mass.CODE_SATURATED if a.sat or b.sat else \
                    mass.m2_code(a.et, b.et, masses.deta[p], mass.delta_phi(a.phi, b.phi))
        masses.max_code = max((masses.code[p] for p in valid), default=0)
        masses.win_count = [sum(1 for p in valid if w.m2_low <= masses.code[p] <= w.m2_high
                                and w.deta_low <= masses.deta[p] <= w.deta_high) for w in old.window]
        result = menu.event(listed, sums, masses, cond.quality_flags, old, event.eg_list, event.tau_list)
        decision = throttle.event(result.fired, cond.zs_count, False, old)
        out.append((listed, event, masses, result.fired, decision.accept))
    return out


def test_v11_menu_gives_v11_decisions_on_central_events():
    rng = np.random.default_rng(21)
    old = convert.v11_default()
    old.seed_threshold = 30
    old.eg_seed_threshold, old.tau_seed_threshold = 40, 60
    old.calib_bin = [k * 16 // V11 for k in range(V11)][::-1]
    old.eta_scale = [int(x) for x in rng.integers(200, 400, size=V11)]
    old.ht_eta_min, old.ht_eta_max = 2, 50
    for c in range(8):
        old.jet_cond[c].et = 150 * c
        old.jet_cond[c].eta_min, old.jet_cond[c].eta_max = c, V11_LAST - 3 * c
        old.eg_cond[c].et, old.eg_cond[c].eta_min, old.eg_cond[c].eta_max = 60 * c, c, 50 - c
        old.tau_cond[c].et, old.tau_cond[c].eta_min, old.tau_cond[c].eta_max = 80 * c, 2 * c, V11_LAST - c
        old.window[c].deta_low, old.window[c].deta_high = c, 10 + 6 * c
        old.window[c].m2_low = mass.m2_code(200 + 150 * c, 200 + 150 * c, 5, 0)
    for i in range(32):
        item = old.item[i]
        item.use_jet, item.jet_sel, item.jet_min = 1, i % 8, 1 + i % 5
        item.use_mass, item.win_sel, item.win_min = i % 2, i % 8, 1 + i % 4
        item.use_eg, item.eg_sel, item.eg_min = i % 3 == 0, i % 8, 1 + i % 2
        item.use_tau, item.tau_sel, item.tau_min = i % 5 == 0, (i + 3) % 8, 1
        item.use_eg, item.use_tau = int(item.use_eg), int(item.use_tau)
    old.cost_base, old.cost_per_tower = 10, 1
    for b in old.bucket:
        b.credit, b.depth = 2000, 6000
    new = convert.settings_from_v11(old)

    raw_v11 = [frames.random_towers(rng, occupancy=occupancy, et_max=300)[FIRST:LAST + 1]
             for occupancy in (0.004, 0.01, 0.02, 0.04, 0.08, 0.0)]
    expected = v11_decisions(raw_v11, old, len(raw_v11))

    none = np.zeros((N_ROWS, N_PHI), dtype=bool)
    back = Backend()
    fired_any = 0
    for raw, (listed, event, masses, fired, accept) in zip(raw_v11, expected):
        cond = towers.condition_settings(convert.towers_from_v11(raw), [0] * 36, none, none, new)
        found = jets.find_jets_settings(cond.et, cond.sat, new)
        front = EventFront(bcid=0, event_num=0, quality_flags=cond.quality_flags, quality_lanes=0,
                           zs_count=cond.zs_count, candidates=found.candidates, cond=cond)
        got = back.event(front, new, busy=False)
        assert [(j.valid, j.sat, j.row - 4 * j.valid, j.phi, j.et) for j in got.jets] == \
            [(j.valid, j.sat, j.row, j.phi, j.et) for j in listed]
        for kind in ("eg", "tau"):
            want_list = getattr(event, f"{kind}_list")
            got_list = getattr(got.clusters, f"{kind}_list")
            assert [None if c is None else (c.row - 4, c.phi, c.et, c.sat, c.iso) for c in got_list] == \
                [None if c is None else (c.row, c.phi, c.et, c.sat, c.iso) for c in want_list]
            assert getattr(got.clusters, f"{kind}_found") == getattr(event, f"{kind}_found")
        assert got.masses.deta == masses.deta and got.masses.code == masses.code
        assert got.masses.win_count == masses.win_count
        assert got.fired == fired and got.accept == accept
        fired_any |= fired
    assert fired_any and any(e[0][1].valid for e in expected)
