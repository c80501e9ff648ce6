import sys
from dataclasses import fields
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel.settings import Settings, Rule
from vymodel import throttle

FIELD_MAX = {f.name: (1 << f.metadata["width"]) - 1 for f in fields(Rule)}
MAX_N = FIELD_MAX["max_accepts"]
MAX_W = FIELD_MAX["window"]


def _free_buckets(rules):
    """Buckets that never limit (cost 0), and the given (N, W) rules enabled."""
    s = Settings()
    for index, (n, w) in enumerate(rules):
        s.rule[index].enable, s.rule[index].max_accepts, s.rule[index].window = 1, n, w
    return s


def _accepts(settings, events, fired=lambda k: 1):
    t = throttle.Throttle()
    return [k for k in range(events) if t.event(fired(k), 0, False, settings).accept]


def _bursts(first, period, events):
    """Events 0 to first-1 of every period."""
    return [k for k in range(events) if k % period < first]


# FIELD RANGES
def test_field_limits():
    assert MAX_N == 31 and MAX_W == 4095
    s = _free_buckets([(MAX_N, 0)])
    assert Settings.unpack(s.pack()) == s


# MAX_ACCEPTS
def test_n_zero_blocks_every_accept():
    s = _free_buckets([(0, 5)])
    t = throttle.Throttle()
    for _ in range(40):
        d = t.event(1, 0, False, s)
        assert not d.accept and d.eligible == 1 and d.veto == 1 << throttle.VETO_RULE
    assert t.veto_count == [0, 40, 0, 0]


@pytest.mark.parametrize("w", [0, 1, 2, MAX_W])
def test_n_zero_any_window(w):
    assert _accepts(_free_buckets([(0, w)]), 50) == []


def test_n_16_window_30():
    # events 0 to 15 of every 30: event 30 sees 15 accepts in events 1 to 29
    assert _accepts(_free_buckets([(16, 30)]), 120) == _bursts(16, 30, 120)


@pytest.mark.parametrize("n", [17, 20, MAX_N])
def test_n_above_16_acts_as_16(n):
    got = _accepts(_free_buckets([(n, 30)]), 120)
    assert got == _bursts(16, 30, 120)
    assert len([k for k in got if k < 30]) == 16


@pytest.mark.parametrize("n", [17, MAX_N])
def test_n_above_16_with_sparse_firing(n):
    # an item firing on even events: 16 accepts take events 0 to 30, events 32 to 38
    # are blocked, and event 40 sees 15 accepts in events 1 to 39
    got = _accepts(_free_buckets([(n, 40)]), 120, fired=lambda k: int(k % 2 == 0))
    assert got == [k for k in range(120) if k % 2 == 0 and k % 40 <= 30]


# WINDOW
@pytest.mark.parametrize("n", [1, 2, 16, MAX_N])
def test_w_zero_acts_as_one(n):
    # no earlier event counts, so every fired event is accepted
    assert _accepts(_free_buckets([(n, 0)]), 60) == list(range(60))


@pytest.mark.parametrize("n", [1, 2, 16])
def test_w_one_accepts_every_event(n):
    assert _accepts(_free_buckets([(n, 1)]), 60) == list(range(60))


def test_w_largest_n_one():
    # the next accept after event 0 is event 4,095, whose 4,094 earlier events hold none
    assert _accepts(_free_buckets([(1, MAX_W)]), 2 * MAX_W + 10) == [0, MAX_W, 2 * MAX_W]


@pytest.mark.parametrize("n", [16, MAX_N])
def test_w_largest_n_16(n):
    got = _accepts(_free_buckets([(n, MAX_W)]), MAX_W + 40)
    assert got == list(range(16)) + list(range(MAX_W, MAX_W + 16))


# RULES TOGETHER
def test_zero_window_rule_beside_a_limiting_rule():
    # W = 0 allows every event, so the (2, 5) rule alone sets the pattern
    assert _accepts(_free_buckets([(20, 0), (2, 5)]), 100) == _bursts(2, 5, 100)


def test_disabled_rule_out_of_range_has_no_effect():
    s = _free_buckets([(0, 0)])
    s.rule[0].enable = 0
    assert _accepts(s, 20) == list(range(20))
