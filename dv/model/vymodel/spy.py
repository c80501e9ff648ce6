from vymodel.frames import N_LANES, N_ROWS
from vymodel.link import event_towers
from vymodel.towers import GOOD

# WORD ADDRESSES
ADDR_W = 13
WORDS = 1 << ADDR_W    # SPY_ADDR wraps from 8,191 to 0
ROW_STRIDE = 64
ROW_WORDS = N_LANES
VERDICT_BASE = ROW_STRIDE * N_ROWS    # 4,096
VERDICT_WORDS = 4
LANES_PER_WORD = 10
VERDICT_BITS = 3
TAG = VERDICT_BASE + VERDICT_WORDS    # 4,100
USED_WORDS = TAG + 1   # the addresses above read zero
BCID_MASK = 0xFFF
EVENT_NUM_MASK = 0xFFFF
TOWER_MASK = 0xFFFF


def row_addr(row, lane):
    return ROW_STRIDE * row + lane


def next_addr(addr):
    """SPY_ADDR after a SPY_DATA read."""
    return (addr + 1) % WORDS


def describe_addr(addr):
    """What a word address holds: ("row", r, w), ("verdicts", k), ("tag",) or ("zero",)."""
    addr %= WORDS
    if addr < VERDICT_BASE:
        row, word = divmod(addr, ROW_STRIDE)
        return ("row", row, word) if word < ROW_WORDS else ("zero",)
    if addr < TAG:
        return ("verdicts", addr - VERDICT_BASE)
    if addr == TAG:
        return ("tag",)
    return ("zero",)


def verdict_word(verdicts, index):
    word = 0
    for slot in range(LANES_PER_WORD):
        lane = LANES_PER_WORD * index + slot
        if lane < N_LANES:
            word |= verdicts[lane] << (VERDICT_BITS * slot)
    return word


def tag_word(bcid, event_num):
    return (bcid & BCID_MASK) | (event_num & EVENT_NUM_MASK) << 16


def capture_image(towers_raw, verdicts, bcid, event_num):
    """Every word of the buffer after it captured the event, as a list indexed by address.

    towers_raw holds the raw tower words (64, 72) as released. The towers of a lane
    that is not good are forced to zero here as well.
    """
    words = [0] * WORDS
    for row in range(N_ROWS):
        for lane in range(N_LANES):
            if verdicts[lane] != GOOD:
                continue
            low = int(towers_raw[row, 2 * lane]) & TOWER_MASK
            high = int(towers_raw[row, 2 * lane + 1]) & TOWER_MASK
            words[row_addr(row, lane)] = low | high << 16
    for index in range(VERDICT_WORDS):
        words[VERDICT_BASE + index] = verdict_word(verdicts, index)
    words[TAG] = tag_word(bcid, event_num)
    return words


def event_image(lane_frames, phase0, verdicts, bcid, event_num):
    """The capture image of the event with phase 0 at phase0, from the frames the lanes delivered."""
    return capture_image(event_towers(lane_frames, phase0, verdicts), verdicts, bcid, event_num)
