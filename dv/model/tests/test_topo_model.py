import math
import random
import re
import sys
from fractions import Fraction
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import mass, record, regs, sums, trijet  # noqa: E402
from vymodel.backend import Backend  # noqa: E402
from vymodel.menu import Menu, item_true, jet_mht_counts  # noqa: E402
from vymodel.settings import Settings  # noqa: E402
from vymodel.sort import EMPTY, Jet  # noqa: E402
from vymodel.sums import Sums  # noqa: E402
from vymodel.types import EventFront  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
COMPONENT_MAX = (1 << 20) - 1
COLUMN_RAD = math.radians(5.0)
BOUNDARY_MARGIN = 2.0**-18
SATURATED = 0xFFFFFF
MANT_MIN = 1 << 17
MANT_MAX = (1 << 18) - 1


# MHT DIRECTION
def test_mht_tangents():
    import mpmath
    mpmath.mp.prec = 200
    assert sums.MHT_TAN == [91739, 184892, 280965, 381650, 488959, 605396, 734221, 879860]
    for k, t in enumerate(sums.MHT_TAN, start=1):
        exact = mpmath.tan(mpmath.pi * 5 * k / 180) * 2**20
        assert t == int(mpmath.floor(exact + mpmath.mpf("0.5"))), k


def test_mht_phi_axes_diagonals_and_zero():
    assert sums.mht_phi(0, 0) == 0
    for a in (1, 2, 3, 1000, 65535, COMPONENT_MAX, 1 << 20):
        b = min(a, COMPONENT_MAX)
        assert sums.mht_phi(b, 0) == 0
        assert sums.mht_phi(0, b) == 18
        assert sums.mht_phi(-a, 0) == 36
        assert sums.mht_phi(0, -a) == 54
        assert sums.mht_phi(b, b) == 9
        assert sums.mht_phi(-b, b) == 27
        assert sums.mht_phi(-a, -a) == 45
        assert sums.mht_phi(b, -b) == 63
    # just past each axis and diagonal, at the largest components
    big = COMPONENT_MAX
    assert sums.mht_phi(big, -1) == 71 and sums.mht_phi(big, 1) == 0
    assert sums.mht_phi(1, big) == 17 and sums.mht_phi(-1, big) == 18
    assert sums.mht_phi(-big, 1) == 35 and sums.mht_phi(-big, -1) == 36
    assert sums.mht_phi(-1, -big) == 53 and sums.mht_phi(1, -big) == 54
    assert sums.mht_phi(big, big - 1) == 8 and sums.mht_phi(big - 1, big) == 9


def _atan2_column(x, y):
    """(column, distance to the nearest column boundary in rad) from float64 atan2."""
    angle = math.atan2(y, x)
    if angle < 0:
        angle += 2 * math.pi
    position = angle / COLUMN_RAD
    column = math.floor(position)
    distance = min(position - column, column + 1 - position) * COLUMN_RAD
    return column % 72, distance


def _direction_vectors():
    rng = random.Random(21)
    vectors = set()
    # every small vector
    for x in range(-96, 97):
        for y in range(-96, 97):
            vectors.add((x, y))
    # rays through every column at radii up to the largest component
    for step in range(72 * 100):
        angle = 2 * math.pi * (step + 0.37) / (72 * 100)
        for radius in [2.0**e for e in range(3, 21)] + [COMPONENT_MAX * math.sqrt(2), COMPONENT_MAX]:
            x = round(radius * math.cos(angle))
            y = round(radius * math.sin(angle))
            vectors.add((max(-COMPONENT_MAX, min(COMPONENT_MAX, x)), max(-COMPONENT_MAX, min(COMPONENT_MAX, y))))
    # the edges of the square of largest components
    for t in range(-COMPONENT_MAX, COMPONENT_MAX + 1, 997):
        for edge in (COMPONENT_MAX, -COMPONENT_MAX, -(1 << 20)):
            vectors.add((edge, t))
            vectors.add((t, edge))
    # just outside the skipped band of every column boundary, at the largest radius
    for k in range(72):
        for offset in (2.0**-17, 2.0**-16, 2.0**-12):
            for sign in (-1, 1):
                angle = k * COLUMN_RAD + sign * offset
                vectors.add((round(COMPONENT_MAX * math.cos(angle)), round(COMPONENT_MAX * math.sin(angle))))
    # uniform over the whole range
    for _ in range(120000):
        vectors.add((rng.randint(-COMPONENT_MAX, COMPONENT_MAX), rng.randint(-COMPONENT_MAX, COMPONENT_MAX)))
    vectors.discard((0, 0))
    return sorted(vectors)


def test_mht_phi_against_atan2():
    checked = skipped = 0
    octants = set()
    wrong = []
    for x, y in _direction_vectors():
        want, distance = _atan2_column(x, y)
        if distance <= BOUNDARY_MARGIN:
            skipped += 1
            continue
        checked += 1
        octants.add(want // 9)
        got = sums.mht_phi(x, y)
        if got != want:
            wrong.append((x, y, got, want))
    print(f"MHT direction: {checked} vectors checked against atan2, {skipped} within 2^-18 rad of a boundary")
    assert not wrong, wrong[:10]
    assert octants == set(range(8))
    assert checked > 250000 and skipped < checked // 100


def test_mht_phi_near_boundaries():
    # the specification holds the column for every vector more than 2^-20 rad from a boundary
    rng = random.Random(22)
    checked = 0
    wrong = []
    for k in range(72):
        for _ in range(1500):
            angle = k * COLUMN_RAD + rng.choice((-1, 1)) * 2.0 ** rng.uniform(-22, -16)
            radius = rng.uniform(0.25, 1.0) * COMPONENT_MAX
            x, y = round(radius * math.cos(angle)), round(radius * math.sin(angle))
            if max(abs(x), abs(y)) > COMPONENT_MAX:
                continue
            want, distance = _atan2_column(x, y)
            if distance <= 2.0**-20:
                continue
            checked += 1
            if sums.mht_phi(x, y) != want:
                wrong.append((x, y, sums.mht_phi(x, y), want, distance))
    print(f"MHT direction: {checked} vectors between 2^-20 and 2^-16 rad of a boundary checked")
    assert not wrong, wrong[:10]
    assert checked > 50000


def test_mht_phi_exact_ties():
    # vectors exactly on a tangent line, y * 2^20 = x * T[k] or x * 2^20 = y * T[k], take the
    # column that starts at 5k degrees (below the diagonal) or at 90 - 5k degrees (above it)
    checked = 0
    for k, t in enumerate(sums.MHT_TAN, start=1):
        v = (t & -t).bit_length() - 1
        near, far = t >> v, 1 << (20 - v)
        for scale in range(1, 4):
            a, b = near * scale, far * scale
            if b <= COMPONENT_MAX:
                assert sums.mht_phi(b, a) == k
                assert sums.mht_phi(-a, b) == 18 + k
                assert sums.mht_phi(a, b) == 18 - k
                assert sums.mht_phi(b, -a) == 72 - k
                checked += 4
        # 2^20 as a component only in the negative direction
        assert sums.mht_phi(-(1 << 20), -t) == 36 + k
        assert sums.mht_phi(t, -(1 << 20)) == 54 + k
        assert sums.mht_phi(-t, -(1 << 20)) == 54 - k
        assert sums.mht_phi(-(1 << 20), t) == 36 - k
        checked += 4
    assert checked > 40


def test_energy_sums_direction_of_one_jet():
    s = Settings()
    for column in range(72):
        jets = [Jet(1, 0, 30, column, 5000)] + [EMPTY] * 11
        out = sums.energy_sums(jets, s)
        # the MHT points away from the jet, to the centre of the opposite column
        assert out.mht_phi == (column + 36) % 72
        assert out.dphi_mht[0] == 36
        assert out.dphi_mht[1:] == [sums.dphi_mht(0, out.mht_phi)] * 11
    out = sums.energy_sums([EMPTY] * 12, s)
    assert out.mht_phi == 0 and out.dphi_mht == [0] * 12


def test_dphi_mht_wrap():
    for phi in range(72):
        for column in range(72):
            # distance of the column centres in degrees, wrapped to 0 to 180
            degrees = abs((5.0 * (phi - column) + 180.0) % 360.0 - 180.0)
            assert sums.dphi_mht(phi, column) == round(degrees / 5.0), (phi, column)
    assert sums.dphi_mht(0, 71) == 1 and sums.dphi_mht(71, 0) == 1
    assert sums.dphi_mht(0, 36) == 36 and sums.dphi_mht(35, 71) == 36 and sums.dphi_mht(70, 2) == 4


# JET-MHT CONDITIONS
def _cond(**fields):
    from vymodel.settings import JetMhtCond
    cond = JetMhtCond()
    for name, value in fields.items():
        setattr(cond, name, value)
    return cond


def test_jet_mht_counts_lead():
    jets = [Jet(1, 0, 10 + n, n, 100) for n in range(12)]
    dphi = [n % 5 for n in range(12)]
    for lead, want in ((0, 0), (1, 1), (4, 4), (12, 12), (15, 12)):
        assert jet_mht_counts(jets, dphi, [_cond(lead=lead)]) == [want], lead
    # empty entries are never counted, whatever their dPhi
    holes = list(jets)
    holes[1] = holes[3] = EMPTY
    assert jet_mht_counts(holes, dphi, [_cond(lead=4), _cond(lead=12), _cond(lead=0)]) == [2, 10, 0]


def test_jet_mht_counts_cuts():
    jets = [Jet(1, 0, 4, 0, 50), Jet(1, 0, 20, 0, 49), Jet(1, 0, 59, 0, 80), Jet(1, 1, 3, 0, 0xFFFF),
            Jet(1, 0, 60, 0, 60)] + [EMPTY] * 7
    dphi = [0, 4, 5, 36, 4, 0, 0, 0, 0, 0, 0, 0]
    conds = [_cond(et=50), _cond(eta_min=4, eta_max=59), _cond(dphi_low=0, dphi_high=4),
             _cond(et=50, eta_min=4, eta_max=59, dphi_low=5, dphi_high=36, lead=3)]
    assert jet_mht_counts(jets, dphi, conds) == [4, 3, 3, 1]
    # reset conditions count every valid jet
    assert jet_mht_counts(jets, dphi, [_cond()] * 4) == [5] * 4


def _item(**fields):
    s = Settings()
    item = s.item[0]
    for name, value in fields.items():
        setattr(item, name, value)
    return item


def _jet_mht_term(item, count, mht_pass, cond):
    sums_ = Sums(mht_pass=mht_pass)
    return item_true(item, [0] * 8, sums_, mass.Masses(), 0, jet_mht=[count] * 4, jet_mht_conds=[cond] * 4)


@pytest.mark.parametrize("at_most", [0, 1])
def test_jet_mht_item_modes(at_most):
    for count in range(13):
        for n in range(16):
            item = _item(use_jet_mht=1, jet_mht_sel=2, jet_mht_at_most=at_most, jet_mht_count=n)
            want = count <= n if at_most else count >= n
            assert _jet_mht_term(item, count, 0b0100, _cond(mht_sel=2)) == want
            # MHT threshold failed: false in both modes
            assert not _jet_mht_term(item, count, 0b1011, _cond(mht_sel=2))


def test_jet_mht_threshold_rule():
    item = _item(use_jet_mht=1, jet_mht_sel=1, jet_mht_at_most=1, jet_mht_count=0)
    assert _jet_mht_term(item, 0, 0b0001, _cond(mht_sel=0))
    assert not _jet_mht_term(item, 0, 0b0000, _cond(mht_sel=0))
    assert not _jet_mht_term(item, 0, 0b0111, _cond(mht_sel=3))
    # the selected condition's own MHT_SEL decides
    conds = [_cond(mht_sel=0), _cond(mht_sel=3), _cond(mht_sel=0), _cond(mht_sel=0)]
    sums_ = Sums(mht_pass=0b0001)
    assert not item_true(item, [0] * 8, sums_, mass.Masses(), 0, jet_mht=[0] * 4, jet_mht_conds=conds)
    sums_ = Sums(mht_pass=0b1000)
    assert item_true(item, [0] * 8, sums_, mass.Masses(), 0, jet_mht=[0] * 4, jet_mht_conds=conds)


def test_min_dphi_veto_through_the_menu():
    # no jet of the leading four within 4 columns of the MHT
    s = Settings()
    s.mht2_threshold[0] = 1
    s.jet_mht_cond[0].lead, s.jet_mht_cond[0].dphi_high = 4, 4
    s.item[0].use_jet_mht, s.item[0].jet_mht_at_most, s.item[0].jet_mht_count = 1, 1, 0
    s.item[1].use_jet_mht, s.item[1].jet_mht_count = 1, 1
    s.item_mask = 0
    # the MHT of the first two jets points to column 43, and the two jets of 100
    # cancel each other exactly
    clean = [Jet(1, 0, 30, 0, 300), Jet(1, 0, 30, 20, 200)] + [EMPTY] * 10
    near = clean[:2] + [Jet(1, 0, 40, 43, 20)] + [EMPTY] * 9
    far_fifth = clean[:2] + [Jet(1, 0, 20, 15, 100), Jet(1, 0, 20, 51, 100), Jet(1, 0, 40, 43, 20)] + [EMPTY] * 7
    for jets, counts in ((clean, 0), (near, 1), (far_fifth, 0)):
        z = sums.energy_sums(jets, s)
        assert z.mht_pass & 1 and z.mht_phi == 43
        result = Menu().event(jets, z, mass.Masses(), 0, s)
        assert result.jet_mht_counts[0] == counts
        assert result.true & 0b11 == (0b01 if counts == 0 else 0b10)
    # two equal jets back to back: zero MHT, term false in both modes
    balanced = [Jet(1, 0, 30, 10, 300), Jet(1, 0, 30, 46, 300)] + [EMPTY] * 10
    z = sums.energy_sums(balanced, s)
    assert (z.mht_x, z.mht_y, z.mht_phi, z.mht_pass & 1) == (0, 0, 0, 0)
    assert Menu().event(balanced, z, mass.Masses(), 0, s).true == 0


# TRIJET CODES
def test_triplet_order():
    assert trijet.TRIPLETS == [
        (0, 1, 2), (0, 1, 3), (0, 1, 4), (0, 1, 5), (0, 2, 3), (0, 2, 4), (0, 2, 5), (0, 3, 4), (0, 3, 5),
        (0, 4, 5), (1, 2, 3), (1, 2, 4), (1, 2, 5), (1, 3, 4), (1, 3, 5), (1, 4, 5), (2, 3, 4), (2, 3, 5),
        (2, 4, 5), (3, 4, 5)]


def _code(exp, mant):
    return (exp << 18) | mant


def _exact_rule(codes):
    """The trijet rule in exact rationals: values aligned to the largest exponent,
    truncated, summed and renormalized one bit at a time."""
    if SATURATED in codes:
        return SATURATED
    top = max(c >> 18 for c in codes)
    unit = Fraction(2) ** top
    total = sum(math.floor(Fraction((c & MANT_MAX) * 2 ** (c >> 18)) / unit) for c in codes)
    if total == 0:
        return 0
    exp = top
    while total >= 2 * MANT_MIN:
        total //= 2
        exp += 1
    return SATURATED if exp > 62 else _code(exp, total)


def _value(code):
    return Fraction(code & MANT_MAX) * Fraction(2) ** ((code >> 18) - 33)


def test_trijet_code_every_alignment_shift():
    rng = random.Random(5)
    top = 40
    checked = 0
    for shift in range(20):
        largest = _code(top, MANT_MIN)
        for low_b in (MANT_MIN, MANT_MAX, rng.randint(MANT_MIN, MANT_MAX)):
            for low_c, shift_c in ((MANT_MIN, shift), (MANT_MAX, 0), (rng.randint(MANT_MIN, MANT_MAX), shift // 2)):
                codes = [largest, _code(top - shift, low_b), _code(top - shift_c, low_c)]
                want = _exact_rule(codes)
                for order in ((0, 1, 2), (2, 0, 1), (1, 2, 0)):
                    assert trijet.trijet_code(*(codes[n] for n in order)) == want, (shift, codes)
                # truncation only: at most two units of the alignment and three of the shift
                exact = sum(_value(c) for c in codes)
                assert 0 <= exact - _value(want) < 5 * Fraction(2) ** (top - 33)
                checked += 1
        if shift >= 18:
            assert trijet.trijet_code(largest, _code(top - shift, MANT_MAX), _code(top - shift, MANT_MAX)) == largest
    # normalization steps of 0, 1 and 2
    assert trijet.trijet_code(_code(top, MANT_MIN), 0, 0) == _code(top, MANT_MIN)
    assert trijet.trijet_code(_code(top, MANT_MIN), _code(top, MANT_MIN), 0) == _code(top + 1, MANT_MIN)
    assert trijet.trijet_code(*[_code(top, MANT_MAX)] * 3) == _code(top + 2, (3 * MANT_MAX) >> 2)
    # sums on either side of 2^18 and 2^19
    assert trijet.trijet_code(_code(top, MANT_MIN), _code(top - 1, MANT_MAX - 1), 0) == _code(top, MANT_MAX)
    assert trijet.trijet_code(_code(top, MANT_MAX), _code(top, MANT_MAX), _code(top - 17, MANT_MIN)) == \
        _code(top + 1, MANT_MAX)
    assert trijet.trijet_code(_code(top, MANT_MAX), _code(top, MANT_MAX), _code(top - 16, MANT_MIN)) == \
        _code(top + 2, MANT_MIN)
    assert checked == 20 * 9


def test_trijet_code_saturation_overflow_and_zero():
    assert trijet.trijet_code(0, 0, 0) == 0
    assert trijet.trijet_code(SATURATED, 0, 0) == SATURATED
    assert trijet.trijet_code(_code(20, MANT_MIN), SATURATED, _code(20, MANT_MIN)) == SATURATED
    assert trijet.trijet_code(_code(20, MANT_MIN), _code(20, MANT_MIN), SATURATED) == SATURATED
    # E' above 62
    assert trijet.trijet_code(*[_code(62, MANT_MAX)] * 3) == SATURATED
    assert trijet.trijet_code(_code(62, MANT_MIN), _code(62, MANT_MIN), 0) == SATURATED
    assert trijet.trijet_code(*[_code(61, MANT_MAX)] * 3) == SATURATED
    # E' of 62 still a code
    assert trijet.trijet_code(_code(61, MANT_MIN), _code(61, MANT_MIN), 0) == _code(62, MANT_MIN)
    assert trijet.trijet_code(_code(62, MANT_MAX), _code(44, MANT_MAX), 0) == _code(62, MANT_MAX)
    assert trijet.trijet_code(_code(60, MANT_MAX), _code(60, MANT_MAX), _code(60, MANT_MAX)) == _code(62, (3 * MANT_MAX) >> 2)
    rng = random.Random(8)
    for _ in range(3000):
        codes = [rng.choice([0, _code(rng.randint(1, 62), rng.randint(MANT_MIN, MANT_MAX))]) for _ in range(3)]
        assert trijet.trijet_code(*codes) == _exact_rule(codes), codes


# TRIJET ACCURACY
def _random_list(rng, separated):
    """Six valid jets at distinct towers; separated keeps them at least 5 rows or 5 columns
    apart, as two jets of the finder are."""
    jets = []
    while len(jets) < 6:
        row, phi = rng.randrange(64), rng.randrange(72)
        gap = 5 if separated else 1
        if any(abs(row - j.row) < gap and mass.delta_phi(phi, j.phi) < gap for j in jets):
            continue
        et = rng.choice([rng.randint(1, 4), rng.randint(1, 300), rng.randint(1000, 0xFFFF), rng.randint(1, 0xFFFF)])
        jets.append(Jet(1, 0, row, phi, et))
    return jets + [EMPTY] * 6


def _trijet_errors(rng, events, separated):
    worst, worst_case, count = 0.0, None, 0
    s = Settings()
    for _ in range(events):
        jets = _random_list(rng, separated)
        out = trijet.trijets(jets, mass.pair_masses(jets, s), s)
        for t, triplet in enumerate(trijet.TRIPLETS):
            if out.codes[t] == SATURATED:
                continue
            three = [jets[n] for n in triplet]
            ref = trijet.m2_float_trijet(three)
            error = abs(mass.decode(out.codes[t]) - ref) / ref
            count += 1
            if error > worst:
                worst, worst_case = error, three
    return worst, worst_case, count


# Listed as a known issue: the accuracy rule holds for jets at least 5 rows or
# 5 columns apart, which every pair of a list is. Closer pairs carry the
# rounding of the 2.16 cos term into their pair code (1.5e-3 at dEta 0, dPhi 1).
@pytest.mark.xfail(strict=True, reason="trijet accuracy needs jets 5 rows or 5 columns apart")
def test_trijet_accuracy_any_list():
    # also jets closer than 5 rows and 5 columns, which the finder never lists
    worst, case, count = _trijet_errors(random.Random(31), 2500, separated=False)
    print(f"trijet accuracy, any list: worst {worst:.3e} ({worst * 2**11:.3f} of 2^-11) over {count} triplets, {case}")
    assert count == 2500 * 20
    assert worst < 2.0**-11, case


def test_trijet_accuracy_finder_lists():
    worst, case, count = _trijet_errors(random.Random(32), 2500, separated=True)
    print(f"trijet accuracy, jets 5 rows or columns apart: worst {worst:.3e} ({worst * 2**11:.3f} of 2^-11) "
          f"over {count} triplets, {case}")
    assert count == 2500 * 20
    assert worst < 2.0**-11, case


def test_trijet_reference_identity():
    rng = random.Random(33)
    worst_pairs = worst_lab = 0.0
    count = 0
    for _ in range(1500):
        jets = _random_list(rng, separated=False)
        for triplet in trijet.TRIPLETS:
            three = [jets[n] for n in triplet]
            ref = trijet.m2_float_trijet(three)
            pairs = sum(mass.m2_float_rows(a.et, b.et, a.row, b.row, mass.delta_phi(a.phi, b.phi))
                        for a, b in ((three[0], three[1]), (three[0], three[2]), (three[1], three[2])))
            worst_pairs = max(worst_pairs, abs(ref - pairs) / pairs)
            worst_lab = max(worst_lab, abs(trijet.m2_float_trijet_lab(three) - ref) / ref)
            count += 1
    print(f"four-vector reference: {count} triplets, worst {worst_pairs:.2e} from the pair sum, "
          f"{worst_lab:.2e} from the lab-frame float64 sum")
    assert worst_pairs < 1e-12
    assert worst_lab < 1e-8


def test_trijet_saturation_and_forward_extremes():
    s = Settings()
    # a saturated jet saturates every triplet it is in
    jets = [Jet(1, 1, 30, 0, 0xFFFF)] + [Jet(1, 0, 10 + 6 * n, 12 * n, 500) for n in range(1, 6)] + [EMPTY] * 6
    out = trijet.trijets(jets, mass.pair_masses(jets, s), s)
    for t, triplet in enumerate(trijet.TRIPLETS):
        assert (out.codes[t] == SATURATED) == (0 in triplet)
    assert out.max_code == SATURATED and out.win_count == [20] * 4
    # largest unsaturated: three jets of 65535 spread over the forward rows
    jets = [Jet(1, 0, 0, 0, 0xFFFF), Jet(1, 0, 63, 36, 0xFFFF), Jet(1, 0, 63, 12, 0xFFFF)] + [EMPTY] * 9
    out = trijet.trijets(jets, mass.pair_masses(jets, s), s)
    assert out.codes[0] != SATURATED and out.codes[0] >> 18 <= 62
    ref = trijet.m2_float_trijet(jets[:3])
    assert abs(mass.decode(out.codes[0]) - ref) / ref < 2.0**-11


# TRIJET WINDOWS
def test_trijets_validity_windows_and_largest():
    s = Settings()
    jets = [Jet(1, 0, 10, 0, 400), Jet(1, 0, 20, 10, 300), Jet(1, 0, 30, 20, 200), EMPTY,
            Jet(1, 0, 55, 40, 100)] + [EMPTY] * 7
    masses = mass.pair_masses(jets, s)
    out = trijet.trijets(jets, masses, s)
    valid = [t for t, tri in enumerate(trijet.TRIPLETS) if 3 not in tri and 5 not in tri]
    assert valid == [0, 2, 5, 11]
    assert all(out.codes[t] == 0 for t in range(20) if t not in valid)
    assert all(out.codes[t] != 0 for t in valid)
    assert out.max_code == max(out.codes) and out.win_count == [4] * 4
    deta = {t: max(mass.delta_eta(jets[a].row, jets[b].row)
                   for a, b in ((tri[0], tri[1]), (tri[0], tri[2]), (tri[1], tri[2])))
            for t, tri in enumerate(trijet.TRIPLETS) if t in valid}
    assert deta == {0: 20, 2: 45, 5: 45, 11: 35}
    codes = sorted(out.codes[t] for t in valid)
    w = s.trijet_window
    w[0].et_min = 200                                   # drops the triplets with jet 4
    w[1].et_min = 201                                   # and those with jet 2
    w[2].deta_max = 35                                  # largest pair dEta at most 35
    w[3].m2_low, w[3].m2_high = codes[1], codes[2]      # both ends inclusive
    out = trijet.trijets(jets, masses, s)
    assert out.win_count == [1, 0, 2, 2]
    w[2].deta_max = 34
    w[3].m2_low = w[3].m2_high = codes[3]
    assert trijet.trijets(jets, masses, s).win_count == [1, 0, 1, 1]
    none = trijet.trijets([EMPTY] * 12, mass.pair_masses([EMPTY] * 12, s), Settings())
    assert none.codes == [0] * 20 and none.max_code == 0 and none.win_count == [0] * 4


def test_trijet_item_term():
    counts = trijet.Trijets()
    counts.win_count = [0, 3, 20, 1]
    for sel in range(4):
        for minimum in range(32):
            item = _item(use_trijet=1, trijet_sel=sel, trijet_min=minimum)
            assert item_true(item, [0] * 8, Sums(), mass.Masses(), 0, trijets=counts) == \
                (counts.win_count[sel] >= minimum)
    assert not item_true(_item(), [0] * 8, Sums(), mass.Masses(), 0, trijets=counts)


# RECORD
def test_record_word_59():
    jets = [EMPTY] * 12
    z = Sums(mht_phi=71)
    counts = trijet.Trijets()
    counts.max_code, counts.win_count = 0xABCDEF, [20, 5, 0, 19]
    w = record.record_words(1, 2, False, True, 0, 0, jets, z, mass.Masses(), 0, 0, 0, trijets=counts)
    assert len(w) == 60 and (w[0] >> 20) & 0xF == 4
    assert w[59] == 0xABCDEF | (20 << 24) | (5 << 32) | (0 << 40) | (19 << 48) | (71 << 56)
    assert w[59] & 0x80E0E0E0E0000000 == 0 and w[59] >> 63 == 0
    for t in range(4):
        counts.win_count = [0] * 4
        counts.win_count[t] = 31
        counts.max_code = 0
        w = record.record_words(1, 2, False, True, 0, 0, jets, Sums(), mass.Masses(), 0, 0, 0, trijets=counts)
        assert w[59] == 0x1F << (8 * t + 24)
    w = record.record_words(1, 2, False, True, 0, 0, jets, Sums(mht_phi=71), mass.Masses(), 0, 0, 0)
    assert w[59] == 71 << 56
    assert record.describe_word(59) == "trijets and MHT direction"


def test_backend_trijets_and_jet_mht_in_the_decision():
    s = Settings()
    s.mht2_threshold[1] = 1
    s.item[2].use_trijet, s.item[2].trijet_sel, s.item[2].trijet_min = 1, 1, 4
    s.item[3].use_trijet, s.item[3].trijet_sel, s.item[3].trijet_min = 1, 1, 5
    s.item[4].use_jet_mht, s.item[4].jet_mht_sel, s.item[4].jet_mht_count = 1, 3, 2
    s.jet_mht_cond[3].mht_sel, s.jet_mht_cond[3].dphi_low = 1, 20
    jets = [Jet(1, 0, 30, 0, 400), Jet(1, 0, 40, 20, 300), Jet(1, 0, 20, 30, 200), Jet(1, 0, 50, 50, 100)]
    jets += [EMPTY] * 8
    out = Backend().decide(EventFront(bcid=3, event_num=4, quality_flags=0, quality_lanes=0, zs_count=0),
                           jets, s, busy=False)
    assert out.trijets.win_count == [4, 4, 4, 4] and out.trijets.max_code == max(out.trijets.codes)
    assert out.sums.mht_phi == sums.mht_phi(out.sums.mht_x, out.sums.mht_y)
    far = sum(1 for n in range(4) if sums.dphi_mht(jets[n].phi, out.sums.mht_phi) >= 20)
    assert out.jet_mht_counts[3] == far
    assert out.true == (1 << 2) | ((far >= 2) << 4)
    words = out.record()
    assert words[59] & 0xFFFFFF == out.trijets.max_code
    assert [(words[59] >> (24 + 8 * t)) & 0x1F for t in range(4)] == [4] * 4
    assert words[59] >> 56 == out.sums.mht_phi


# SETTINGS AND REGISTERS
def _interface_resets():
    """Reset column of the staging table of the interface note, by register name."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    pattern = re.compile(r"^(0x[0-9A-Fa-f]{4})(?: \+ [^`]*?)?\s+``(\w+)(?:\[\w\])?``\s+(0x[0-9A-Fa-f]{8})\s", re.M)
    return {name: (int(base, 16), int(reset, 16)) for base, name, reset in pattern.findall(text)}


NEW_REGISTERS = {
    # name: (address of element n, elements)
    "ITEM_TOPO": (regs.item_topo_reg, 32),
    "TRIJET_M2_LOW": (lambda t: regs.trijet_window_reg(t, 0), 4),
    "TRIJET_M2_HIGH": (lambda t: regs.trijet_window_reg(t, 1), 4),
    "TRIJET_ET_MIN": (lambda t: regs.trijet_window_reg(t, 2), 4),
    "TRIJET_DETA_MAX": (lambda t: regs.trijet_window_reg(t, 3), 4),
    "JET_MHT_COND": (lambda c: regs.jet_mht_reg(c, 0), 4),
    "JET_MHT_RANGE": (lambda c: regs.jet_mht_reg(c, 1), 4),
}


def test_new_register_resets_match_interface():
    table = _interface_resets()
    words = regs.staging_words(Settings())
    missing = [name for name in NEW_REGISTERS if name not in table]
    assert not missing, f"no reset in the interface note for {missing}"
    for name, (address, count) in NEW_REGISTERS.items():
        base, reset = table[name]
        assert address(0) == base, name
        for n in range(count):
            assert words[address(n)] == reset, (name, n)
    assert (table["JET_MHT_COND"][1], table["JET_MHT_RANGE"][1]) == (0x000C0000, 0x24003F00)
    assert (table["TRIJET_M2_HIGH"][1], table["TRIJET_DETA_MAX"][1], table["ITEM_TOPO"][1]) == (0xFFFFFF, 95, 0)


def test_new_settings_reset_and_encoding():
    s = Settings()
    for cond in s.jet_mht_cond:
        assert (cond.et, cond.eta_min, cond.eta_max, cond.dphi_low, cond.dphi_high, cond.lead, cond.mht_sel) == \
            (0, 0, 63, 0, 36, 12, 0)
    for win in s.trijet_window:
        assert (win.m2_low, win.m2_high, win.et_min, win.deta_max) == (0, 0xFFFFFF, 0, 95)
    item = s.item[7]
    assert (item.use_trijet, item.trijet_sel, item.trijet_min, item.use_jet_mht, item.jet_mht_sel,
            item.jet_mht_at_most, item.jet_mht_count) == (0,) * 7
    item.use_trijet, item.trijet_sel, item.trijet_min = 1, 3, 20
    item.use_jet_mht, item.jet_mht_sel, item.jet_mht_at_most, item.jet_mht_count = 1, 2, 1, 15
    cond = s.jet_mht_cond[2]
    cond.et, cond.lead, cond.mht_sel = 0xFFFF, 4, 3
    cond.eta_min, cond.eta_max, cond.dphi_low, cond.dphi_high = 4, 59, 33, 36
    win = s.trijet_window[3]
    win.m2_low, win.m2_high, win.et_min, win.deta_max = 0x123456, 0xFEDCBA, 0xBEEF, 0x7F
    words = regs.staging_words(s)
    assert words[0x1800 + 4 * 7] == 0x1 | 0x2 | 0x4 | (3 << 4) | (20 << 8) | (2 << 16) | (15 << 20)
    assert words[0x18C0 + 8 * 2] == 0xFFFF | (4 << 16) | (3 << 24)
    assert words[0x18C4 + 8 * 2] == 4 | (59 << 8) | (33 << 16) | (36 << 24)
    assert [words[0x1880 + 0x30 + 4 * k] for k in range(4)] == [0x123456, 0xFEDCBA, 0xBEEF, 0x7F]
    assert regs.settings_from_staging(words) == s
    masks = regs.staging_masks()
    assert masks[0x1800] == 0x00F31F37
    assert (masks[0x18C0], masks[0x18C4]) == (0x030FFFFF, 0x3F3F3F3F)
    assert [masks[0x1880 + 4 * k] for k in range(4)] == [0xFFFFFF, 0xFFFFFF, 0xFFFF, 0x7F]
    assert regs.region(0x18DC) == "staging" and regs.region(0x18E0) is None
    assert regs.region(0x187C) == "staging" and regs.region(0x18BC) == "staging"
    assert regs.region(0x1FFC) is None

