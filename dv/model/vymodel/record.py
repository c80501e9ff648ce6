REC_WORDS = 47
REC_MARKER = 0xA5
JET_WORD0 = 2
PAIR_WORD0 = 14
MASK64 = (1 << 64) - 1


def _u(value, width):
    return value & ((1 << width) - 1)


def record_words(bcid, event_num, drop, accept, quality_flags, quality_lanes, jets, sums, masses,
                 fired, eligible, veto):
    w = [0] * REC_WORDS
    w[0] = (REC_MARKER << 56) | (bcid << 44) | (event_num << 28) | (int(drop) << 27) | (int(accept) << 26)
    w[1] = (quality_flags << 48) | quality_lanes
    for k in range(6):
        w[JET_WORD0 + k] = jets[2 * k].word() | (jets[2 * k + 1].word() << 32)
    w[8] = sums.ht | (_u(sums.mht_x, 21) << 32)
    w[9] = _u(sums.mht_y, 21)
    w[10] = sums.mht2
    w[11] = masses.max_code | (sums.ht_pass << 24) | (sums.mht_pass << 28) | (fired << 32)
    w[12] = sum(c << (7 * n) for n, c in enumerate(masses.win_count))
    w[13] = eligible | (int(accept) << 32) | (veto << 33)
    for k in range(33):
        lo = (masses.deta[2 * k] << 24) | masses.code[2 * k]
        hi = (masses.deta[2 * k + 1] << 24) | masses.code[2 * k + 1]
        w[PAIR_WORD0 + k] = lo | (hi << 32)
    assert all(0 <= x <= MASK64 for x in w)
    return w


def describe_word(index):
    if index == 0:
        return "header"
    if index == 1:
        return "quality"
    if JET_WORD0 <= index < JET_WORD0 + 6:
        return f"jets {2 * (index - 2)},{2 * (index - 2) + 1}"
    if index < PAIR_WORD0:
        return ["ht/mht_x", "mht_y", "mht2", "max/pass/fired", "windows", "decision"][index - 8]
    return f"pairs {2 * (index - 14)},{2 * (index - 14) + 1}"
