import random
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import rho

SUM_MAX = 60480
THRESHOLDS = 16


def _word(et, sat=0, other=0, bad_parity=False):
    word = (et & 0x3FF) | (other & 0xF) << 10 | (sat & 1) << 14
    parity = bin(word).count("1") & 1
    return word | (parity ^ int(bad_parity)) << 15


def _random_rows(rand):
    rows = []
    for _ in range(64):
        row = []
        for _ in range(72):
            kind = rand.random()
            if kind < 0.6:
                et = rand.randrange(0, 18)
            elif kind < 0.8:
                et = rand.randrange(0, 1024)
            else:
                et = rand.randrange(0, 4)
            row.append(_word(et, sat=rand.random() < 0.03, other=rand.randrange(16),
                             bad_parity=rand.random() < 0.03))
        rows.append(row)
    return rows


def test_recip_ends():
    assert rho.rho_recip(0) == 0
    assert rho.rho_recip(1) == 613_566_757
    assert rho.rho_recip(36) == 17_043_522
    assert all(rho.rho_recip(g) < 1 << 30 for g in range(1, 37))


def test_recip_exact_for_every_sum():
    sums = np.arange(SUM_MAX + 1, dtype=np.int64)
    for good in range(1, 37):
        by_recip = (sums * rho.rho_recip(good)) >> 24
        by_divide = (4096 * sums) // (112 * good)
        mismatch = np.nonzero(by_recip != by_divide)[0]
        assert mismatch.size == 0, (good, int(sums[mismatch[0]]))


def test_tower_e():
    assert rho.tower_e(_word(7)) == 7
    assert rho.tower_e(_word(1000, bad_parity=True)) == 0
    assert rho.tower_e(_word(3, sat=1)) == 1023
    assert rho.tower_e(_word(3, sat=1, bad_parity=True)) == 0
    assert rho.tower_e(_word(5, other=0xF)) == 5
    for word in range(1 << 16):
        odd = bin(word).count("1") & 1
        expected = 0 if odd else (1023 if word & 0x4000 else word & 0x3FF)
        assert rho.tower_e(word) == expected


@pytest.mark.parametrize("seed", range(20))
def test_lane_count_identity(seed):
    rand = random.Random(seed)
    rows = _random_rows(rand)
    verdicts = [0 if rand.random() < 0.7 else rand.randrange(1, 7) for _ in range(36)]

    # per-lane counts c_t, t = 1..16
    counts = np.zeros((36, THRESHOLDS + 1), dtype=np.int64)
    for r in range(rho.ROW_FIRST, rho.ROW_LAST + 1):
        for phi, word in enumerate(rows[r]):
            e = rho.tower_e(word)
            for t in range(1, THRESHOLDS + 1):
                counts[phi // 2, t] += e >= t
    assert counts.max() <= 112
    good = np.array([v == 0 for v in verdicts])
    total = counts[good].sum(axis=0)

    for cap in range(16):
        by_counts = int(total[1:cap + 1].sum()) - cap * int(total[cap + 1])
        assert by_counts == rho.rho_sum(rows, verdicts, cap), cap


@pytest.mark.parametrize("seed", range(10))
def test_estimate_against_fraction(seed):
    rand = random.Random(100 + seed)
    rows = _random_rows(rand)
    for _ in range(4):
        verdicts = [0 if rand.random() < rand.random() else rand.randrange(1, 7)
                    for _ in range(36)]
        cap = rand.randrange(16)
        total, value, good = rho.rho_estimate(rows, verdicts, cap)
        assert good == verdicts.count(0)
        if good == 0:
            assert value == 0
            continue
        mean = Fraction(total, 112 * good)
        assert value == int(mean * 4096)
        assert 0 <= mean - Fraction(value, 4096) < Fraction(1, 4096)


def test_estimate_limits():
    full = [[_word(15)] * 72 for _ in range(64)]
    assert rho.rho_estimate(full, [0] * 36, 15) == (SUM_MAX, 15 << 12, 36)
    assert rho.rho_estimate(full, [0] * 36, 14) == (0, 0, 36)
    assert rho.rho_estimate(full, [1] * 36, 15) == (0, 0, 0)
    assert rho.rho_estimate(full, [0] * 36, 0) == (0, 0, 36)

    # forward rows never count
    forward = [[_word(5) if r < 4 or r > 59 else 0 for _ in range(72)] for r in range(64)]
    assert rho.rho_estimate(forward, [0] * 36, 15) == (0, 0, 36)


def test_term():
    assert rho.rho_term(15 << 12, 0xFFFF) == 15359
    assert rho.rho_term(1 << 12, 81 << 6) == 81
    assert rho.rho_term((1 << 12) - 1, 1 << 6) == 0
    rand = random.Random(7)
    for _ in range(1000):
        value, area = rand.randrange(15 << 12 | 1), rand.randrange(1 << 16)
        assert rho.rho_term(value, area) == int(Fraction(value, 4096) * Fraction(area, 64))
