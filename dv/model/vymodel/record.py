from .clusters import candidate_word, N_LIST
from .geometry import DETA_MAX

REC_WORDS = 60
REC_MARKER = 0xA5
REC_FORMAT = 4           # 64-row numbering, trijet word, RHO in word 9
FORMAT_LSB = 20
DETA_LSB = 24
JET_WORD0 = 2
PAIR_WORD0 = 14
EG_WORD0 = 47
TAU_WORD0 = 53
TOPO_WORD = 59
TRIJET_COUNT_LSB = 24
TRIJET_COUNT_STRIDE = 8
TRIJET_COUNT_W = 5
MHT_PHI_LSB = 56
MHT_PHI_W = 7
RHO_WORD = 9
RHO_LSB = 32
RHO_W = 16
RHO_GOOD_LSB = 48
RHO_GOOD_W = 6
CODE_W = 24
FOUND_W = 10
MASK64 = (1 << 64) - 1


def _u(value, width):
    return value & ((1 << width) - 1)


def record_words(bcid, event_num, drop, accept, quality_flags, quality_lanes, jets, sums, masses,
                 fired, eligible, veto, eg_list=None, tau_list=None, eg_found=0, tau_found=0, trijets=None,
                 rho=0, good=0):
    """The 60 words of an event's record; candidate lists hold Candidate or None entries,
    trijets the largest trijet code and window counts (None for an event without triplets),
    and rho and good the RHO (4.12) and G of the event."""
    eg_list = list(eg_list) if eg_list is not None else [None] * N_LIST
    tau_list = list(tau_list) if tau_list is not None else [None] * N_LIST
    assert len(eg_list) == len(tau_list) == N_LIST
    assert 0 <= eg_found < (1 << FOUND_W) and 0 <= tau_found < (1 << FOUND_W)
    assert all(0 <= d <= DETA_MAX for d in masses.deta)
    w = [0] * REC_WORDS
    w[0] = (REC_MARKER << 56) | (bcid << 44) | (event_num << 28) | (int(drop) << 27) | (int(accept) << 26)
    w[0] |= (REC_FORMAT << FORMAT_LSB) | (eg_found << FOUND_W) | tau_found
    w[1] = (quality_flags << 48) | quality_lanes
    for k in range(6):
        w[JET_WORD0 + k] = jets[2 * k].word() | (jets[2 * k + 1].word() << 32)
    w[8] = sums.ht | (_u(sums.mht_x, 21) << 32)
    assert 0 <= rho < (1 << RHO_W) and 0 <= good < (1 << RHO_GOOD_W)
    w[RHO_WORD] = _u(sums.mht_y, 21) | (rho << RHO_LSB) | (good << RHO_GOOD_LSB)
    w[10] = sums.mht2
    w[11] = masses.max_code | (sums.ht_pass << 24) | (sums.mht_pass << 28) | (fired << 32)
    w[12] = sum(c << (7 * n) for n, c in enumerate(masses.win_count))
    w[13] = eligible | (int(accept) << 32) | (veto << 33)
    for k in range(33):
        lo = (masses.deta[2 * k] << DETA_LSB) | masses.code[2 * k]
        hi = (masses.deta[2 * k + 1] << DETA_LSB) | masses.code[2 * k + 1]
        w[PAIR_WORD0 + k] = lo | (hi << 32)
    for word0, entries in ((EG_WORD0, eg_list), (TAU_WORD0, tau_list)):
        for k in range(N_LIST // 2):
            w[word0 + k] = candidate_word(entries[2 * k]) | (candidate_word(entries[2 * k + 1]) << 32)
    w[TOPO_WORD] = topo_word(trijets, sums.mht_phi)
    assert all(0 <= x <= MASK64 for x in w)
    return w


def topo_word(trijets, mht_phi):
    """Word 59: largest trijet code, trijet window counts and MHT_PHI."""
    assert 0 <= mht_phi < (1 << MHT_PHI_W)
    word = mht_phi << MHT_PHI_LSB
    if trijets is None:
        return word
    assert 0 <= trijets.max_code < (1 << CODE_W)
    word |= trijets.max_code
    for t, count in enumerate(trijets.win_count):
        assert 0 <= count < (1 << TRIJET_COUNT_W)
        word |= count << (TRIJET_COUNT_LSB + TRIJET_COUNT_STRIDE * t)
    return word


def describe_word(index):
    if index == 0:
        return "header, format and found counts"
    if index == 1:
        return "quality"
    if JET_WORD0 <= index < JET_WORD0 + 6:
        return f"jets {2 * (index - 2)},{2 * (index - 2) + 1}"
    if index < PAIR_WORD0:
        return ["ht/mht_x", "mht_y/rho/g", "mht2", "max/pass/fired", "windows", "decision"][index - 8]
    if index < EG_WORD0:
        return f"pairs {2 * (index - 14)},{2 * (index - 14) + 1}"
    if index < TAU_WORD0:
        return f"e/gamma {2 * (index - EG_WORD0)},{2 * (index - EG_WORD0) + 1}"
    if index == TOPO_WORD:
        return "trijets and MHT direction"
    return f"tau {2 * (index - TAU_WORD0)},{2 * (index - TAU_WORD0) + 1}"
