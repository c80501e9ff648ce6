import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import frames, hotmon, jets, link, towers  # noqa: E402

N_ROWS = frames.N_ROWS
N_PHI = frames.N_PHI


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def test_crc(rng):
    for _ in range(4):
        words = [int(w) for w in rng.integers(0, 1 << 32, size=frames.TRAILER_WORD)]
        data = b"".join(w.to_bytes(4, "little") for w in words)
        assert len(data) == frames.CRC_BYTES == 260
        assert frames.frame_crc(words) == crc32_bitwise(data) == zlib.crc32(data)
    assert crc32_bitwise(b"123456789") == 0xCBF43926


def test_tower_words(rng):
    for _ in range(200):
        et, had, fg, sat = int(rng.integers(1024)), int(rng.integers(8)), int(rng.integers(2)), bool(rng.integers(2))
        word = frames.make_tower(et, had, fg, sat)
        assert bin(word).count("1") % 2 == 0
        assert frames.tower_parity_ok(word)
        assert not frames.tower_parity_ok(frames.make_tower(et, had, fg, sat, bad_parity=True))
    raw = frames.random_towers(rng, parity_rate=0.1)
    scalar = np.array([[bin(int(w)).count("1") & 1 for w in row] for row in raw], dtype=bool)
    assert (frames.parity_bad_array(raw) == scalar).all()
    assert frames.header_fields(frames.make_header(0xABC, 5, 33)) == {
        "bcid": 0xABC, "slot": 5, "lane": 33, "reserved": 0, "marker": 0xF7}
    raw = frames.random_towers(rng)
    lane_frames = [frames.make_frame(raw, lane, 100, 3) for lane in range(frames.N_LANES)]
    assert (frames.towers_from_frames(lane_frames) == raw).all()


def jets_scalar(et, sat, seed):
    """Slow loop version of the jet finder, for comparison only."""
    def val(arr, r, p):
        return int(arr[r][p % N_PHI]) if 0 <= r < N_ROWS else 0

    out = {}
    for c in range(N_ROWS):
        for p in range(N_PHI):
            e = int(et[c][p])
            is_max = True
            for dr in range(-4, 5):
                for dp in range(-4, 5):
                    if (dr, dp) == (0, 0) or not 0 <= c + dr < N_ROWS:
                        continue
                    n = val(et, c + dr, p + dp)
                    if dr < 0 or (dr == 0 and dp < 0):
                        is_max &= e > n
                    else:
                        is_max &= e >= n
            s = sum(val(et, c + dr, p + dp) for dr in range(-4, 5) for dp in range(-4, 5))
            strips = [
                sum(val(et, c + dr, p + dp) for dr in range(5, 8) for dp in range(-4, 5)),
                sum(val(et, c + dr, p + dp) for dr in range(-7, -4) for dp in range(-4, 5)),
                sum(val(et, c + dr, p + dp) for dr in range(-4, 5) for dp in range(5, 8)),
                sum(val(et, c + dr, p + dp) for dr in range(-4, 5) for dp in range(-7, -4)),
            ]
            raw = s - (sum(strips) - max(strips))
            wsat = any(val(sat, c + dr, p + dp) for dr in range(-4, 5) for dp in range(-4, 5))
            if is_max and e >= seed and raw > 0:
                out[(c, p)] = (raw, wsat)
    return out


def test_jets(rng):
    # lone tower
    for (c, p, e) in ((0, 0, 5), (27, 40, 1023), (55, 71, 300), (N_ROWS - 1, 71, 300)):
        et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
        et[c, p] = e
        result = jets.find_jets(et, np.zeros_like(et), 1)
        assert [(j.row, j.phi, j.et) for j in result.candidates] == [(c, p, e)]
    # a lone tower below the seed gives nothing
    et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    et[10, 10] = 4
    assert jets.find_jets(et, np.zeros_like(et), 5).candidates == []
    # rectangular plateaus, one straddling phi 0, each resolve to their first corner
    for (c0, p0, h, w) in ((10, 20, 3, 3), (20, 68, 12, 9), (0, 0, N_ROWS, 30), (40, 50, 16, 2)):
        et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
        for r in range(c0, min(c0 + h, N_ROWS)):
            for dp in range(w):
                et[r, (p0 + dp) % N_PHI] = 77
        result = jets.find_jets(et, np.zeros_like(et), 1)
        assert [(j.row, j.phi) for j in result.candidates] == [(c0, p0)], result.candidates
    # a full phi ring of equal towers has no maximum in its first row
    et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    et[30, :] = 50
    assert jets.find_jets(et, np.zeros_like(et), 1).candidates == []
    # equal neighbours: the earlier of two equal towers loses, the later one wins
    for dr in range(-4, 5):
        for dp in range(-4, 5):
            if (dr, dp) == (0, 0):
                continue
            et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
            et[28, 1] = 9
            et[28 + dr, (1 + dp) % N_PHI] = 9
            got = [(j.row, j.phi) for j in jets.find_jets(et, np.zeros_like(et), 1).candidates]
            first = min((28, 1), (28 + dr, (1 + dp)), key=lambda rp: (rp[0], rp[1]))
            assert got == [(first[0], first[1] % N_PHI)], (dr, dp, got)
    # a 9x9 block of 1,022 saturates nothing but reaches 82,782
    et = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    et[20:29, 70:72] = 1022
    et[20:29, 0:7] = 1022
    sat = np.zeros_like(et)
    result = jets.find_jets(et, sat, 1)
    assert (24, 2) in [(j.row, j.phi) for j in result.candidates] or result.raw_et[24, 2] == 82782
    assert result.sum[24, 2] == 81 * 1022
    # random events against the loop version, also at full occupancy
    for occupancy in (0.05, 1.0):
        raw = frames.random_towers(rng, occupancy=occupancy, sat_rate=0.01)
        cond = towers.condition(raw, [0] * 36, np.zeros((N_ROWS, N_PHI), bool),
                                np.zeros((N_ROWS, N_PHI), bool), False, [256] * N_ROWS, 0)
        result = jets.find_jets(cond.et, cond.sat, 3)
        got = {(j.row, j.phi): (j.et, j.sat) for j in result.candidates}
        assert got == jets_scalar(cond.et, cond.sat, 3)
        # local maxima keep their distance
        maxima = list(zip(*np.nonzero(result.local_max)))
        for i, (r1, p1) in enumerate(maxima):
            for (r2, p2) in maxima[i + 1:]:
                dphi = min(abs(p1 - p2), N_PHI - abs(p1 - p2))
                assert abs(r1 - r2) >= 5 or dphi >= 5


def test_conditioning(rng):
    raw = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    raw[0, 0] = frames.make_tower(100)
    raw[0, 1] = frames.make_tower(100, bad_parity=True)
    raw[0, 2] = frames.make_tower(0, sat=True)
    raw[0, 3] = frames.make_tower(1023)
    raw[0, 4] = frames.make_tower(1000)
    raw[0, 5] = frames.make_tower(500)
    raw[1, 6] = frames.make_tower(500)
    scale = [256] * N_ROWS
    scale[0] = 600
    manual = np.zeros((N_ROWS, N_PHI), bool)
    manual[1, 6] = True
    cond = towers.condition(raw, [0] * 36, manual, np.zeros_like(manual), False, scale, 0)
    assert list(cond.et[0, :6]) == [234, 0, 1023, 1023, 1022, 1022]
    assert cond.et[1, 6] == 0
    assert list(cond.sat[0, :6]) == [False, False, True, True, False, False]
    assert cond.parity_errors == 1 and cond.saturated == 2 and cond.zs_count == 5
    assert cond.quality_flags == towers.QF_PARITY | towers.QF_SATURATED
    verdicts = [0] * 36
    verdicts[0] = towers.CRC
    verdicts[5] = towers.DISABLED
    cond = towers.condition(raw, verdicts, manual, np.zeros_like(manual), False, scale, 0)
    assert cond.et[0, :2].sum() == 0 and cond.parity_errors == 0
    assert cond.quality_lanes == 0b100001
    assert cond.quality_flags == towers.QF_LANE_ERROR | towers.QF_CRC | towers.QF_SATURATED


def test_hot_monitor():
    settings = {"hot_enable": 1, "hot_threshold": 1000, "hot_rise": 32, "hot_fall": 1,
                "hot_mask_level": 128, "hot_release_level": 64}
    mon = hotmon.HotMonitor()
    raw = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    raw[7, 9] = frames.make_tower(1000)
    masked_at = None
    for event in range(10):
        if mon.mask_for_event()[7, 9] and masked_at is None:
            masked_at = event
        verdicts = [0] * 36
        if event == 2:
            verdicts[4] = towers.CRC     # the tower's lane is zeroed inside the window
        mon.update(raw, verdicts, settings)
    assert masked_at == hotmon.masking_event(128, 32) + 1 == 5
    # quiet tower released at 64
    quiet = np.zeros_like(raw)
    events = 0
    while mon.mask[7, 9]:
        mon.update(quiet, [0] * 36, settings)
        events += 1
    assert events == 255 - 64 and mon.count[7, 9] == 64
    # stuck saturation bit with ET 0 fires
    mon = hotmon.HotMonitor()
    raw[7, 9] = frames.make_tower(0, sat=True)
    for _ in range(4):
        mon.update(raw, [0] * 36, settings)
    assert mon.mask[7, 9]


def test_link():
    raw = np.zeros((N_ROWS, N_PHI), dtype=np.int64)
    beats = [[] for _ in range(frames.N_LANES)]
    base = 1000
    for event in range(8):
        for lane in range(frames.N_LANES):
            start = base + 81 * event + lane % (link.SKEW_MAX + 1)
            words = frames.make_frame(raw, lane, (500 + 9 * event) % 3564, 2)
            beats[lane] += [(start + i, w, i == frames.TRAILER_WORD) for i, w in enumerate(words)]
    lane_frames = link.parse_lanes(beats)
    lock = link.predict_lock(lane_frames, base - 100, 2, (1 << 36) - 1)
    # skews 0, 1 and 2 count 36, 28 and 21 lanes, so the latest majority is at skew 2
    assert lock.locked and lock.count == 21
    assert (lock.first_event - base) % 81 == 2
    assert lock.first_period - (base - 100) >= link.START_MIN and lock.first_event - lock.first_period == 4
    first = (lock.first_event - base) // 81
    assert lock.first_bcid == (500 + 9 * first) % 3564
    verdicts = link.event_verdicts(lane_frames, lock.first_event, lock.first_bcid, 2, (1 << 36) - 1)
    assert verdicts == [0] * 36
    # lane 0 one clock past the on-time limit is late
    shifted = [[(c + 2 + link.ON_TIME_LATE + 1, d, l) for c, d, l in beats[0]]]
    assert link.lane_verdict(link.parse_lanes(shifted)[0], lock.first_event, lock.first_bcid, 2, True) == towers.LATE


@pytest.fixture
def rng():
    return np.random.default_rng(1)
