import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel import link, regs, spy  # noqa: E402
from vymodel.geometry import N_PHI, N_ROWS  # noqa: E402
from vymodel.towers import CRC, DISABLED, GOOD, HEADER, LATE  # noqa: E402

LAST = N_ROWS - 1


# SPY BUFFER IMAGE
def test_spy_row_words():
    raw = np.zeros((N_ROWS, N_PHI), dtype=np.uint16)
    raw[0, 0] = 0x1234
    raw[0, 1] = 0xABCD
    raw[LAST, 70] = 0x0007
    raw[LAST, 71] = 0x8001
    raw[3, 22] = 0x0005
    raw[3, 23] = 0x0006
    raw[20, 9] = 0x4321
    verdicts = [GOOD] * 36
    verdicts[11] = CRC
    words = spy.capture_image(raw, verdicts, 0, 0)
    assert len(words) == 8192
    assert words[0] == 0xABCD1234
    assert words[4067] == 0x80010007          # row 63, lane 35
    assert words[1284] == 0x43210000          # row 20, lane 4, phi 9 in the upper half
    assert words[203] == 0                    # row 3, lane 11 is not good
    nonzero = {addr for addr, word in enumerate(words[:4096]) if word}
    assert nonzero == {0, 4067, 1284}


def test_spy_verdict_words():
    verdicts = [GOOD] * 36
    verdicts[0] = DISABLED
    verdicts[9] = LATE
    verdicts[10] = CRC
    verdicts[35] = HEADER
    words = spy.capture_image(np.zeros((N_ROWS, N_PHI), dtype=np.uint16), verdicts, 0, 0)
    assert words[4096:4100] == [0x30000001, 0x00000004, 0x00000000, 0x00018000]

    verdicts = [LATE] * 36
    words = spy.capture_image(np.zeros((N_ROWS, N_PHI), dtype=np.uint16), verdicts, 0, 0)
    assert words[4096:4100] == [0x36DB6DB6, 0x36DB6DB6, 0x36DB6DB6, 0x00036DB6]


def test_spy_tag_and_unused_words():
    raw = np.full((N_ROWS, N_PHI), 0xFFFF, dtype=np.uint16)
    words = spy.capture_image(raw, [GOOD] * 36, 3563, 65535)
    assert words[4100] == 0xFFFF0DEB
    assert spy.capture_image(raw, [GOOD] * 36, 9, 0x12345)[4100] == 0x23450009
    for row in (0, 31, 55, 63):
        assert words[64 * row + 35] == 0xFFFFFFFF
        assert words[64 * row + 36:64 * row + 64] == [0] * 28
    assert words[4101:] == [0] * 4091


def test_spy_event_image_from_frames():
    phase0 = 5000
    lane_frames = []
    for lane in range(36):
        body = [(row << 24) | (lane << 16) | (0x100 + row) for row in range(N_ROWS)]
        frame = link.RxFrame(lane=lane, header_clock=phase0 + lane % 7, header=0, words=[0] + body)
        lane_frames.append([frame])
    verdicts = [GOOD] * 36
    verdicts[6] = CRC
    words = spy.event_image(lane_frames, phase0, verdicts, 1234, 77)
    assert words[0] == 0x00000100                 # row 0, lane 0
    assert words[64 * 2 + 5] == 0x02050102        # row 2, lane 5
    assert words[64 * 55 + 35] == 0x37230137      # row 55, lane 35
    assert words[64 * 63 + 35] == 0x3F23013F      # row 63, lane 35
    assert words[64 * 10 + 6] == 0                # lane 6 zeroed
    assert words[4096] == 4 << 18
    assert words[4100] == 77 << 16 | 1234


# COUNTER FIGURES OF ONE EVENT
def decision(accept, fired, veto, eligible):
    return SimpleNamespace(accept=accept, fired=fired, veto=veto, eligible=eligible)


def nonzero(add):
    return {addr: value for addr, value in add.items() if value}


def test_counter_groups():
    groups = regs.counter_groups()
    assert len(groups["lane"]) == 180
    assert groups["lane"][:6] == [0x0400, 0x0404, 0x0408, 0x040C, 0x0410, 0x0420]
    assert groups["tower"] == [0x0900, 0x0904, 0x0908, 0x090C]
    assert groups["drop"] == [0x0918]
    assert groups["decision"][:6] == [0x0910, 0x0914, 0x0920, 0x0924, 0x0928, 0x092C]
    assert groups["decision"][6] == 0x0A00 and groups["decision"][-1] == 0x0AFC
    assert len(groups["decision"]) == 70


def test_event_counts_vetoed():
    verdicts = [GOOD] * 36
    verdicts[3] = CRC
    verdicts[9] = LATE
    verdicts[20] = DISABLED
    add = regs.event_counts(verdicts, SimpleNamespace(parity_errors=5, saturated=2), 1, 0,
                            decision(accept=0, fired=0b101, veto=0b0101, eligible=0b100), dropped=True)
    assert len(add) == 255
    assert nonzero(add) == {
        0x0468: 1,              # lane 3 crc
        0x0530: 1,              # lane 9 late
        0x0900: 5, 0x0904: 2, 0x0908: 1,
        0x0910: 1, 0x0918: 1,
        0x0920: 1, 0x0928: 1,   # busy and global bucket
        0x0A00: 1, 0x0A08: 1,
    }


def test_event_counts_accepted():
    verdicts = [GOOD] * 36
    verdicts[35] = HEADER
    add = regs.event_counts(verdicts, SimpleNamespace(parity_errors=0, saturated=0), 0, 3,
                            decision(accept=1, fired=0b11, veto=0b1000, eligible=0b10), dropped=False)
    assert nonzero(add) == {
        0x0864: 1,              # lane 35 header
        0x090C: 3,
        0x0910: 1, 0x0914: 1,
        0x0A00: 1, 0x0A04: 1, 0x0A84: 1,
    }


def test_event_counts_no_item_fired():
    add = regs.event_counts([GOOD] * 36, SimpleNamespace(parity_errors=0, saturated=0), 0, 0,
                            decision(accept=0, fired=0, veto=0b1111, eligible=0), dropped=False)
    assert nonzero(add) == {0x0910: 1}


# COUNTER CLEAR WITH EVENTS IN FLIGHT
def counts(values):
    add = dict.fromkeys(regs.counter_addresses(), 0)
    add.update(values)
    return add


LANE_A = regs.lane_err(3, 2)
LANE_B = regs.lane_err(4, 2)
EVENT_A = (0, counts({LANE_A: 1, 0x0900: 7, 0x0910: 1, 0x0918: 1}))
EVENT_B = (81, counts({LANE_B: 1, 0x0900: 2, 0x0910: 1}))


def only(options, group):
    sets = options[group]
    assert len(sets) == 1
    return nonzero(sets[0])


def test_counted_after_clear_boundaries():
    # lane errors of an event are taken in one clock of its phases 74 to 82
    assert regs.counted_after_clear(1000, 1074, "lane") is True
    assert regs.counted_after_clear(1000, 1075, "lane") is None
    assert regs.counted_after_clear(1000, 1082, "lane") is None
    assert regs.counted_after_clear(1000, 1083, "lane") is False
    assert regs.counted_after_clear(1000, 1139, "tower") is True
    assert regs.counted_after_clear(1000, 1171, "tower") is False
    assert regs.counted_after_clear(1000, 1181, "decision") is True
    assert regs.counted_after_clear(1000, 1182, "decision") is None
    assert regs.counted_after_clear(1000, 1184, "decision") is None
    assert regs.counted_after_clear(1000, 1185, "decision") is False
    assert regs.counted_after_clear(1000, 1182, "drop") is True
    assert regs.counted_after_clear(1000, 1186, "drop") is None
    assert regs.counted_after_clear(1000, 1187, "drop") is False


def test_clear_between_counting_ranges():
    # clock 102: phase 102 of A (lane taken, towers not yet), phase 21 of B
    options, open_events = regs.allowed_after_clear([EVENT_A, EVENT_B], (102,))
    assert only(options, "lane") == {LANE_B: 1}
    assert only(options, "tower") == {0x0900: 9}
    assert only(options, "decision") == {0x0910: 2}
    assert only(options, "drop") == {0x0918: 1}
    assert open_events == {"lane": [], "tower": [], "decision": [], "drop": []}


def test_clear_inside_a_range():
    # clock 152: phase 152 of A is inside its tower range, phase 71 of B before its lane range
    options, open_events = regs.allowed_after_clear([EVENT_A, EVENT_B], (152,))
    assert only(options, "lane") == {LANE_B: 1}
    assert sorted(nonzero(values)[0x0900] for values in options["tower"]) == [2, 9]
    assert open_events["tower"] == [0]
    assert only(options, "decision") == {0x0910: 2}


def test_clear_clock_uncertain_by_one():
    # done at 155 or 156: phase 74 or 75 of B, the first clock of its lane range or after it
    options, open_events = regs.allowed_after_clear([EVENT_A, EVENT_B], (154, 155))
    assert only(options, "lane") == {LANE_B: 1}
    options, open_events = regs.allowed_after_clear([EVENT_A, EVENT_B], (155, 156))
    assert open_events["lane"] == [81]
    assert [nonzero(values) for values in options["lane"]] == [{}, {LANE_B: 1}]


def test_clear_event_without_figures_is_not_open():
    # B has no tower figures, so a clear inside its tower range leaves one choice
    quiet = (81, counts({0x0910: 1}))
    options, open_events = regs.allowed_after_clear([EVENT_A, quiet], (81 + 142,))
    assert open_events["tower"] == []
    assert only(options, "tower") == {}
    assert only(options, "decision") == {0x0910: 1}


def test_clear_two_open_events():
    # clock 183: A at phase 183 (decision and drop open), B at phase 102 (lane cleared)
    options, open_events = regs.allowed_after_clear([EVENT_A, EVENT_B], (183,))
    assert open_events["decision"] == [0] and open_events["drop"] == [0]
    assert sorted(nonzero(values).get(0x0910, 0) for values in options["decision"]) == [1, 2]
    assert sorted(nonzero(values).get(0x0918, 0) for values in options["drop"]) == [0, 1]
    assert only(options, "lane") == {}
    both = [(0, counts({0x0900: 1})), (81, counts({0x0900: 4}))]
    options, open_events = regs.allowed_after_clear(both, (81 + 152,))
    assert open_events["tower"] == [81]
    assert sorted(values[0x0900] for values in options["tower"]) == [0, 4]


def test_clear_read_before_counting():
    # read at clock 251 (phase 170 of B): B's towers are not certain to be counted yet
    options, _ = regs.allowed_after_clear([EVENT_A, EVENT_B], (102,), read_clock=251)
    assert only(options, "lane") == {LANE_B: 1}
    assert only(options, "tower") == {0x0900: 7}
    assert only(options, "decision") == {0x0910: 1}
    options, _ = regs.allowed_after_clear([EVENT_A, EVENT_B], (102,), read_clock=252)
    assert only(options, "tower") == {0x0900: 9}


def test_clear_mismatch():
    sets = [{0x0900: 1, 0x0904: 2}, {0x0900: 1, 0x0904: 3}]
    assert regs.clear_mismatch(sets, {0x0900: 1, 0x0904: 3}) == []
    assert regs.clear_mismatch(sets, {0x0900: 1, 0x0904: 2}) == []
    assert regs.clear_mismatch(sets, {0x0900: 0, 0x0904: 2}) == ["0x0900 reads 0, model 1"]
    assert regs.clear_mismatch(sets, {0x0900: 1, 0x0904: 4}) == ["0x0904 reads 4, model 2"]
