import itertools

from .geometry import DETA_W, N_LANES, N_PHI
from .settings import Settings, N_ROWS, N_HT_THR, N_MHT_THR, N_WINDOWS, N_JET_CONDS, N_ITEMS, \
    N_BUCKETS, N_RULES, N_CLUS_CONDS, N_TRIJET_WINDOWS, N_JET_MHT_CONDS
from .towers import CRC, HEADER, LATE, LENGTH, OVERFLOW

# CONTROL AND STATUS
ID = 0x0000
CONTROL = 0x0004
RESYNC = 0x0008
COMMIT = 0x000C
STATUS = 0x0010
LANE_ENABLE_LO = 0x0014
LANE_ENABLE_HI = 0x0018
SLOT = 0x001C
ORBIT = 0x0020
CFG_ERROR_LO = 0x0024
CFG_ERROR_HI = 0x0028
COUNTER_CLEAR = 0x002C
HOT_CLEAR = 0x0030
SPY_CONTROL = 0x0034
SPY_BCID = 0x0038
SPY_STATUS = 0x003C
SPY_EVENT = 0x0040
SPY_ADDR = 0x0044
SPY_DATA = 0x0048
SPY_CONTROL_ARM = 1 << 0
SPY_CONTROL_MODE = 1 << 1
SPY_ADDR_W = 13
SPY_WORDS = 1 << SPY_ADDR_W

ID_VALUE = 0x56590104  # "VY", version 1.4
STATUS_INIT_DONE = 1 << 0
STATUS_LOCKED = 1 << 1
STATUS_SEARCHING = 1 << 2
STATUS_COMMIT_PENDING = 1 << 3
STATUS_ACTIVE_BANK = 1 << 4

# COUNTERS
N_ERR_KINDS = 5
PARITY_ERRORS = 0x0900
SATURATED_TOWERS = 0x0904
MASKS_SET = 0x0908
MASKS_RELEASED = 0x090C
EVENTS_DECIDED = 0x0910
EVENTS_ACCEPTED = 0x0914
RECORDS_DROPPED = 0x0918


def lane_err(lane, kind):
    return 0x0400 + 0x20 * lane + 4 * kind


def veto(cause):
    return 0x0920 + 4 * cause


def item_fired(item):
    return 0x0A00 + 4 * item


def item_accepted(item):
    return 0x0A80 + 4 * item


# STAGING SETTINGS
def eta_scale(row):
    return 0x1000 + 4 * row


def calib_bin(row):
    return 0x1100 + 4 * row


ZS_THRESHOLD = 0x1200
HOT_ENABLE = 0x1204
HOT_THRESHOLD = 0x1208
HOT_RISE = 0x120C
HOT_FALL = 0x1210
HOT_MASK_LEVEL = 0x1214
HOT_RELEASE_LEVEL = 0x1218
SEED_THRESHOLD = 0x121C
HT_JET_THRESHOLD = 0x1220
HT_ETA_MIN = 0x1224
HT_ETA_MAX = 0x1228
ITEM_MASK = 0x122C
COST_BASE = 0x1230
COST_PER_TOWER = 0x1234
EG_SEED_THRESHOLD = 0x1238
TAU_SEED_THRESHOLD = 0x123C
EG_HAD_FRAC_MAX = 0x1280
EG_FG_VETO = 0x1284
SEED_ROW_MIN = 0x1288
SEED_ROW_MAX = 0x128C
RHO_CAP = 0x1290
PU_MODE = 0x1294


def rho_jet_area(row):
    return 0x1900 + 4 * row


def rho_eg_area(row):
    return 0x1A00 + 4 * row


def rho_tau_area(row):
    return 0x1B00 + 4 * row


def ht_threshold(n):
    return 0x1240 + 4 * n


def mht2_threshold_lo(n):
    return 0x1260 + 8 * n


def mht2_threshold_hi(n):
    return 0x1264 + 8 * n


def window(w, field_index):
    """field 0 m2_low, 1 m2_high, 2 deta_low, 3 deta_high"""
    return 0x1300 + 0x10 * w + 4 * field_index


def jet_cond(c, field_index):
    """field 0 et, 1 eta_min, 2 eta_max"""
    return 0x1380 + 0x10 * c + 4 * field_index


def item_reg(i, field_index):
    """field 0 terms, 1 veto mask, 2 prescale, 3 cluster"""
    return 0x1400 + 0x10 * i + 4 * field_index


def item_cluster_reg(i):
    return item_reg(i, 3)


def eg_cond(c):
    return 0x1720 + 4 * c


def tau_cond(c):
    return 0x1740 + 4 * c


def bucket_reg(b, field_index):
    """field 0 credit, 1 depth"""
    return 0x1600 + 8 * b + 4 * field_index


def rule_reg(n):
    return 0x1780 + 4 * n


def item_topo_reg(i):
    return 0x1800 + 4 * i


def trijet_window_reg(t, field_index):
    """field 0 m2_low, 1 m2_high, 2 et_min, 3 deta_max"""
    return 0x1880 + 0x10 * t + 4 * field_index


def jet_mht_reg(c, field_index):
    """field 0 JET_MHT_COND, 1 JET_MHT_RANGE"""
    return 0x18C0 + 8 * c + 4 * field_index


def item_terms(item):
    return (item.use_jet | (item.use_ht << 1) | (item.use_mht << 2) | (item.use_mass << 3)
            | (item.use_veto << 4) | (item.jet_sel << 8) | (item.jet_min << 12) | (item.ht_sel << 16)
            | (item.mht_sel << 18) | (item.win_sel << 20) | (item.win_min << 24))


# ITEM_CLUSTER fields: 0 USE_EG, 1 USE_TAU, 6:4 EG_SEL, 11:8 EG_MIN, 14:12 TAU_SEL, 19:16 TAU_MIN
CLUSTER_FIELDS = (("use_eg", 0, 1), ("use_tau", 1, 1), ("eg_sel", 4, 3), ("eg_min", 8, 4),
                  ("tau_sel", 12, 3), ("tau_min", 16, 4))
# EG_COND and TAU_COND fields: 13:0 ET, 15 ISO, 21:16 ETA_MIN, 29:24 ETA_MAX
CLUS_COND_FIELDS = (("et", 0, 14), ("iso", 15, 1), ("eta_min", 16, 6), ("eta_max", 24, 6))
CLUS_COND_RESET = 0x3F000000
# ITEM_TOPO fields: 0 USE_TRIJET, 1 USE_JET_MHT, 2 JET_MHT_AT_MOST, 5:4 TRIJET_SEL, 12:8 TRIJET_MIN,
# 17:16 JET_MHT_SEL, 23:20 JET_MHT_N
TOPO_FIELDS = (("use_trijet", 0, 1), ("use_jet_mht", 1, 1), ("jet_mht_at_most", 2, 1), ("trijet_sel", 4, 2),
               ("trijet_min", 8, 5), ("jet_mht_sel", 16, 2), ("jet_mht_count", 20, 4))
TRIJET_WINDOW_WIDTHS = (24, 24, 16, DETA_W)
# JET_MHT_COND fields: 15:0 ET, 19:16 LEAD, 25:24 MHT_SEL
JET_MHT_COND_FIELDS = (("et", 0, 16), ("lead", 16, 4), ("mht_sel", 24, 2))
# JET_MHT_RANGE fields: 5:0 ETA_MIN, 13:8 ETA_MAX, 21:16 DPHI_LOW, 29:24 DPHI_HIGH
JET_MHT_RANGE_FIELDS = (("eta_min", 0, 6), ("eta_max", 8, 6), ("dphi_low", 16, 6), ("dphi_high", 24, 6))
JET_MHT_COND_RESET = 0x000C0000
JET_MHT_RANGE_RESET = 0x24003F00


def _fields_mask(layout):
    return sum(((1 << width) - 1) << lsb for _, lsb, width in layout)


def _to_word(obj, layout):
    return sum(getattr(obj, name) << lsb for name, lsb, _ in layout)


def _from_word(obj, word, layout):
    for name, lsb, width in layout:
        setattr(obj, name, (word >> lsb) & ((1 << width) - 1))


def item_cluster(item):
    return _to_word(item, CLUSTER_FIELDS)


def clus_cond_word(cond):
    return _to_word(cond, CLUS_COND_FIELDS)


def item_topo(item):
    return _to_word(item, TOPO_FIELDS)


def trijet_window_words(win):
    return [win.m2_low, win.m2_high, win.et_min, win.deta_max]


def jet_mht_words(cond):
    return [_to_word(cond, JET_MHT_COND_FIELDS), _to_word(cond, JET_MHT_RANGE_FIELDS)]


def rule_word(rule):
    return rule.enable | (rule.max_accepts << 8) | (rule.window << 16)


def staging_words(s):
    """Every staging register as {address: value} for one settings set."""
    w = {}
    for r in range(N_ROWS):
        w[eta_scale(r)] = s.eta_scale[r]
        w[calib_bin(r)] = s.calib_bin[r]
        w[rho_jet_area(r)] = s.rho_jet_area[r]
        w[rho_eg_area(r)] = s.rho_eg_area[r]
        w[rho_tau_area(r)] = s.rho_tau_area[r]
    for addr, value in [(ZS_THRESHOLD, s.zs_threshold), (HOT_ENABLE, s.hot_enable),
                        (HOT_THRESHOLD, s.hot_threshold), (HOT_RISE, s.hot_rise),
                        (HOT_FALL, s.hot_fall), (HOT_MASK_LEVEL, s.hot_mask_level),
                        (HOT_RELEASE_LEVEL, s.hot_release_level),
                        (SEED_THRESHOLD, s.seed_threshold), (HT_JET_THRESHOLD, s.ht_jet_threshold),
                        (HT_ETA_MIN, s.ht_eta_min), (HT_ETA_MAX, s.ht_eta_max),
                        (ITEM_MASK, s.item_mask), (COST_BASE, s.cost_base),
                        (COST_PER_TOWER, s.cost_per_tower), (EG_SEED_THRESHOLD, s.eg_seed_threshold),
                        (TAU_SEED_THRESHOLD, s.tau_seed_threshold), (EG_HAD_FRAC_MAX, s.eg_had_frac_max),
                        (EG_FG_VETO, s.eg_fg_veto), (SEED_ROW_MIN, s.seed_row_min),
                        (SEED_ROW_MAX, s.seed_row_max), (RHO_CAP, s.rho_cap), (PU_MODE, s.pu_mode)]:
        w[addr] = value
    for n in range(N_HT_THR):
        w[ht_threshold(n)] = s.ht_threshold[n]
    for n in range(N_MHT_THR):
        w[mht2_threshold_lo(n)] = s.mht2_threshold[n] & 0xFFFFFFFF
        w[mht2_threshold_hi(n)] = s.mht2_threshold[n] >> 32
    for n, win in enumerate(s.window):
        for k, value in enumerate([win.m2_low, win.m2_high, win.deta_low, win.deta_high]):
            w[window(n, k)] = value
    for n, cond in enumerate(s.jet_cond):
        for k, value in enumerate([cond.et, cond.eta_min, cond.eta_max]):
            w[jet_cond(n, k)] = value
    for n, item in enumerate(s.item):
        w[item_reg(n, 0)] = item_terms(item)
        w[item_reg(n, 1)] = item.veto_mask
        w[item_reg(n, 2)] = item.prescale
        w[item_cluster_reg(n)] = item_cluster(item)
        w[item_topo_reg(n)] = item_topo(item)
    for n, win in enumerate(s.trijet_window):
        for k, value in enumerate(trijet_window_words(win)):
            w[trijet_window_reg(n, k)] = value
    for n, cond in enumerate(s.jet_mht_cond):
        for k, value in enumerate(jet_mht_words(cond)):
            w[jet_mht_reg(n, k)] = value
    for n, bucket in enumerate(s.bucket):
        w[bucket_reg(n, 0)] = bucket.credit
        w[bucket_reg(n, 1)] = bucket.depth
    for n in range(N_CLUS_CONDS):
        w[eg_cond(n)] = clus_cond_word(s.eg_cond[n])
        w[tau_cond(n)] = clus_cond_word(s.tau_cond[n])
    for n, rule in enumerate(s.rule):
        w[rule_reg(n)] = rule_word(rule)
    return w


def settings_writes(new, old=None):
    """APB writes that turn the staging copy from old (or the reset values) into new."""
    old_words = staging_words(old if old is not None else Settings())
    return [(addr, value) for addr, value in sorted(staging_words(new).items())
            if old_words.get(addr) != value]


# IMPLEMENTED BITS
# Writable bit mask of every staging register, from the field widths of the
# interface note. Any address not here (and not in the other blocks) is unmapped.
def staging_masks():
    m = {}
    for r in range(N_ROWS):
        m[eta_scale(r)] = 0x3FF
        m[calib_bin(r)] = 0xF
        m[rho_jet_area(r)] = 0xFFFF
        m[rho_eg_area(r)] = 0xFFFF
        m[rho_tau_area(r)] = 0xFFFF
    for addr, width in [(ZS_THRESHOLD, 10), (HOT_ENABLE, 1), (HOT_THRESHOLD, 10), (HOT_RISE, 8),
                        (HOT_FALL, 8), (HOT_MASK_LEVEL, 8), (HOT_RELEASE_LEVEL, 8),
                        (SEED_THRESHOLD, 10), (HT_JET_THRESHOLD, 16), (HT_ETA_MIN, 6),
                        (HT_ETA_MAX, 6), (ITEM_MASK, 32), (COST_BASE, 16), (COST_PER_TOWER, 8),
                        (EG_SEED_THRESHOLD, 10), (TAU_SEED_THRESHOLD, 10), (EG_HAD_FRAC_MAX, 3),
                        (EG_FG_VETO, 1), (SEED_ROW_MIN, 6), (SEED_ROW_MAX, 6), (RHO_CAP, 4), (PU_MODE, 1)]:
        m[addr] = (1 << width) - 1
    for n in range(N_HT_THR):
        m[ht_threshold(n)] = 0xFFFFF
    for n in range(N_MHT_THR):
        m[mht2_threshold_lo(n)] = 0xFFFFFFFF
        m[mht2_threshold_hi(n)] = 0x1FF
    for n in range(N_WINDOWS):
        for k, width in enumerate([24, 24, DETA_W, DETA_W]):
            m[window(n, k)] = (1 << width) - 1
    for n in range(N_JET_CONDS):
        for k, width in enumerate([16, 6, 6]):
            m[jet_cond(n, k)] = (1 << width) - 1
    terms = 0x1F | (0x7 << 8) | (0xF << 12) | (0x3 << 16) | (0x3 << 18) | (0x7 << 20) | (0x7F << 24)
    for n in range(N_ITEMS):
        m[item_reg(n, 0)] = terms
        m[item_reg(n, 1)] = 0xFFFF
        m[item_reg(n, 2)] = 0xFFFFFF
        m[item_cluster_reg(n)] = _fields_mask(CLUSTER_FIELDS)
        m[item_topo_reg(n)] = _fields_mask(TOPO_FIELDS)
    for n in range(N_TRIJET_WINDOWS):
        for k, width in enumerate(TRIJET_WINDOW_WIDTHS):
            m[trijet_window_reg(n, k)] = (1 << width) - 1
    for n in range(N_JET_MHT_CONDS):
        m[jet_mht_reg(n, 0)] = _fields_mask(JET_MHT_COND_FIELDS)
        m[jet_mht_reg(n, 1)] = _fields_mask(JET_MHT_RANGE_FIELDS)
    for n in range(N_BUCKETS):
        m[bucket_reg(n, 0)] = 0xFFFF
        m[bucket_reg(n, 1)] = 0xFFFFFF
    for n in range(N_CLUS_CONDS):
        m[eg_cond(n)] = _fields_mask(CLUS_COND_FIELDS)
        m[tau_cond(n)] = _fields_mask(CLUS_COND_FIELDS)
    for n in range(N_RULES):
        m[rule_reg(n)] = 0x1 | (0x1F << 8) | (0xFFF << 16)
    return m


CONTROL_REGS = {
    # address: (access, reset, implemented bits)
    ID: ("RO", ID_VALUE, 0xFFFFFFFF),
    CONTROL: ("RW", 0, 0x1),
    RESYNC: ("W1P", 0, 0x1),
    COMMIT: ("RW1", 0, 0x1),
    STATUS: ("RO", None, 0x1F),
    LANE_ENABLE_LO: ("RW", 0xFFFFFFFF, 0xFFFFFFFF),
    LANE_ENABLE_HI: ("RW", 0xF, 0xF),
    SLOT: ("RW", 0, 0xF),
    ORBIT: ("RW", 0xDEC, 0xFFF),
    CFG_ERROR_LO: ("RO", 0, 0xFFFFFFFF),
    CFG_ERROR_HI: ("RO", 0, 0x1),
    COUNTER_CLEAR: ("W1P", 0, 0x1),
    HOT_CLEAR: ("W1P", 0, 0x1),
    SPY_CONTROL: ("RW", 0, SPY_CONTROL_MODE),  # ARM is a pulse and reads 0
    SPY_BCID: ("RW", 0, 0xFFF),
    SPY_STATUS: ("RO", None, 0x0FFF0003),
    SPY_EVENT: ("RO", None, 0xFFFF),
    SPY_ADDR: ("RW", 0, SPY_WORDS - 1),
    SPY_DATA: ("RO", None, 0xFFFFFFFF),
}


def counter_addresses():
    out = [lane_err(lane, kind) for lane in range(N_LANES) for kind in range(N_ERR_KINDS)]
    out += [PARITY_ERRORS, SATURATED_TOWERS, MASKS_SET, MASKS_RELEASED, EVENTS_DECIDED,
            EVENTS_ACCEPTED, RECORDS_DROPPED]
    out += [veto(c) for c in range(4)]
    out += [item_fired(i) for i in range(N_ITEMS)] + [item_accepted(i) for i in range(N_ITEMS)]
    return out


def region(addr):
    """Name of the block an address falls in, or None where unmapped."""
    if addr & 3:
        return None
    if addr in CONTROL_REGS:
        return "control"
    if addr in set(counter_addresses()):
        return "counter"
    if addr in staging_masks():
        return "staging"
    if MASK_WINDOW <= addr < MASK_WINDOW + MASK_ROW_STRIDE * N_ROWS and (addr & 0xF) < 4 * MASK_WORDS:
        return "mask"
    if 0x4000 <= addr < 0x5000:
        return "lut"
    if ISO_WINDOW <= addr < ISO_WINDOW_END:
        return "iso"
    if HOT_WINDOW <= addr < HOT_WINDOW + HOT_ROW_STRIDE * N_ROWS and (addr & 0x1FF) < 4 * N_PHI:
        return "hot"
    return None


# TABLE WINDOWS
MASK_WINDOW = 0x2000
MASK_ROW_STRIDE = 16
MASK_WORDS = 3
HOT_WINDOW = 0x8000
HOT_ROW_STRIDE = 512


def lut_addr(eta_bin, et_bin_index, k):
    return 0x4000 + 256 * eta_bin + 8 * et_bin_index + 4 * k


def mask_addr(row, word):
    return MASK_WINDOW + MASK_ROW_STRIDE * row + 4 * word


def hot_addr(row, phi):
    return HOT_WINDOW + HOT_ROW_STRIDE * row + 4 * phi


def lut_table_addr(eta_bin, et_bin_index, k):
    """Entry address on a unit table port (word address of the LUT window)."""
    return eta_bin * 64 + et_bin_index * 2 + k


# Isolation tables: kind 0 e/gamma, 1 tau, each 16 eta bins by 16 isolation ET bins
ISO_EG = 0
ISO_TAU = 1
N_ISO_ET_BINS = 16
ISO_WINDOW = 0x5000
ISO_WINDOW_END = 0x5800
ISO_THRESHOLD_MASK = 0xFFFF
ISO_RESET = 0xFFFF


def iso_addr(kind, eta_bin, iso_bin):
    """APB address of an entry, 0x5000 (e/gamma) or 0x5400 (tau) + 64 * bin + 4 * isobin."""
    return ISO_WINDOW + 0x400 * kind + 64 * eta_bin + 4 * iso_bin


def iso_table_addr(kind, eta_bin, iso_bin):
    """Entry address on the isolation table port: bit 8 kind, 7:4 eta bin, 3:0 ET bin."""
    return (kind << 8) | (eta_bin << 4) | iso_bin


def iso_entry(addr):
    """(kind, eta bin, isolation ET bin) of an APB address in the isolation windows."""
    word = (addr - ISO_WINDOW) >> 2
    return (word >> 8) & 1, (word >> 4) & 0xF, word & 0xF


def settings_from_staging(words):
    """Settings set held by a staging copy given as {address: value}."""
    s = Settings()
    for r in range(N_ROWS):
        s.eta_scale[r] = words[eta_scale(r)]
        s.calib_bin[r] = words[calib_bin(r)]
        s.rho_jet_area[r] = words[rho_jet_area(r)]
        s.rho_eg_area[r] = words[rho_eg_area(r)]
        s.rho_tau_area[r] = words[rho_tau_area(r)]
    s.zs_threshold = words[ZS_THRESHOLD]
    s.hot_enable = words[HOT_ENABLE]
    s.hot_threshold = words[HOT_THRESHOLD]
    s.hot_rise = words[HOT_RISE]
    s.hot_fall = words[HOT_FALL]
    s.hot_mask_level = words[HOT_MASK_LEVEL]
    s.hot_release_level = words[HOT_RELEASE_LEVEL]
    s.seed_threshold = words[SEED_THRESHOLD]
    s.ht_jet_threshold = words[HT_JET_THRESHOLD]
    s.ht_eta_min = words[HT_ETA_MIN]
    s.ht_eta_max = words[HT_ETA_MAX]
    s.item_mask = words[ITEM_MASK]
    s.cost_base = words[COST_BASE]
    s.cost_per_tower = words[COST_PER_TOWER]
    s.eg_seed_threshold = words[EG_SEED_THRESHOLD]
    s.tau_seed_threshold = words[TAU_SEED_THRESHOLD]
    s.eg_had_frac_max = words[EG_HAD_FRAC_MAX]
    s.eg_fg_veto = words[EG_FG_VETO]
    s.seed_row_min = words[SEED_ROW_MIN]
    s.seed_row_max = words[SEED_ROW_MAX]
    s.rho_cap = words[RHO_CAP]
    s.pu_mode = words[PU_MODE]
    for n in range(N_HT_THR):
        s.ht_threshold[n] = words[ht_threshold(n)]
    for n in range(N_MHT_THR):
        s.mht2_threshold[n] = words[mht2_threshold_lo(n)] | (words[mht2_threshold_hi(n)] << 32)
    for n, win in enumerate(s.window):
        win.m2_low, win.m2_high, win.deta_low, win.deta_high = (words[window(n, k)] for k in range(4))
    for n, cond in enumerate(s.jet_cond):
        cond.et, cond.eta_min, cond.eta_max = (words[jet_cond(n, k)] for k in range(3))
    for n, item in enumerate(s.item):
        terms = words[item_reg(n, 0)]
        item.use_jet, item.use_ht, item.use_mht, item.use_mass, item.use_veto = ((terms >> b) & 1 for b in range(5))
        item.jet_sel = (terms >> 8) & 0x7
        item.jet_min = (terms >> 12) & 0xF
        item.ht_sel = (terms >> 16) & 0x3
        item.mht_sel = (terms >> 18) & 0x3
        item.win_sel = (terms >> 20) & 0x7
        item.win_min = (terms >> 24) & 0x7F
        item.veto_mask = words[item_reg(n, 1)]
        item.prescale = words[item_reg(n, 2)]
        _from_word(item, words[item_cluster_reg(n)], CLUSTER_FIELDS)
        _from_word(item, words[item_topo_reg(n)], TOPO_FIELDS)
    for n, win in enumerate(s.trijet_window):
        win.m2_low, win.m2_high, win.et_min, win.deta_max = (words[trijet_window_reg(n, k)] for k in range(4))
    for n, cond in enumerate(s.jet_mht_cond):
        _from_word(cond, words[jet_mht_reg(n, 0)], JET_MHT_COND_FIELDS)
        _from_word(cond, words[jet_mht_reg(n, 1)], JET_MHT_RANGE_FIELDS)
    for n, bucket in enumerate(s.bucket):
        bucket.credit, bucket.depth = words[bucket_reg(n, 0)], words[bucket_reg(n, 1)]
    for n in range(N_CLUS_CONDS):
        _from_word(s.eg_cond[n], words[eg_cond(n)], CLUS_COND_FIELDS)
        _from_word(s.tau_cond[n], words[tau_cond(n)], CLUS_COND_FIELDS)
    for n, rule in enumerate(s.rule):
        word = words[rule_reg(n)]
        rule.enable, rule.max_accepts, rule.window = word & 1, (word >> 8) & 0x1F, (word >> 16) & 0xFFF
    return s


# COUNTING POINTS
# Phase range of an event in which each counter group takes its figures, and
# the outcome of a COUNTER_CLEAR that completes at a given clock.
COUNT_PHASES = {
    "lane": (74, 82),
    "tower": (139, 170),
    "decision": (181, 184),
    "drop": (182, 186),
}


def counter_group(addr):
    if 0x0400 <= addr < 0x0900:
        return "lane"
    if addr in (PARITY_ERRORS, SATURATED_TOWERS, MASKS_SET, MASKS_RELEASED):
        return "tower"
    if addr == RECORDS_DROPPED:
        return "drop"
    if addr in (EVENTS_DECIDED, EVENTS_ACCEPTED) or 0x0920 <= addr < 0x0B00:
        return "decision"
    raise ValueError(f"{addr:#06x} is not a counter")


def counted_after_clear(phase0, clear_clock, group):
    """True when an event with phase 0 at phase0 stays counted in the group after a clear
    that completes at clear_clock, False when the clear removes it, None when either may happen."""
    first, last = COUNT_PHASES[group]
    if clear_clock <= phase0 + first:
        return True
    if clear_clock > phase0 + last:
        return False
    return None


def counter_groups():
    """Counter addresses by group, in address order."""
    groups = {}
    for addr in counter_addresses():
        groups.setdefault(counter_group(addr), []).append(addr)
    return groups


def event_counts(verdicts, cond, masks_set, masks_released, result, dropped):
    """What one decided event adds to every counter, as {address: amount}.

    cond is the conditioner's outcome of the event, result the decision, and dropped
    tells whether its record was dropped at the output buffer.
    """
    kinds = [LENGTH, HEADER, CRC, OVERFLOW, LATE]
    add = {}
    for lane in range(N_LANES):
        for index, verdict in enumerate(kinds):
            add[lane_err(lane, index)] = int(verdicts[lane] == verdict)
    add[PARITY_ERRORS] = cond.parity_errors
    add[SATURATED_TOWERS] = cond.saturated
    add[MASKS_SET] = masks_set
    add[MASKS_RELEASED] = masks_released
    add[EVENTS_DECIDED] = 1
    add[EVENTS_ACCEPTED] = int(result.accept)
    add[RECORDS_DROPPED] = int(dropped)
    vetoed = bool(result.fired) and not result.accept
    for cause in range(4):
        add[veto(cause)] = int(vetoed and bool(result.veto >> cause & 1))
    for item in range(N_ITEMS):
        add[item_fired(item)] = result.fired >> item & 1
        add[item_accepted(item)] = int(bool(result.accept) and bool(result.eligible >> item & 1))
    return add


def allowed_after_clear(events, clear_clocks, read_clock=None):
    """Every set of counter values a COUNTER_CLEAR allows, per group.

    events holds (phase 0 clock, event_counts) of every decided event, and the clear
    completed in one of clear_clocks. An event whose group counts at or after read_clock
    is left out of that group. Returns per group the list of {address: value} sets and the
    phase 0 clocks of the events that may go either way.
    """
    options = {}
    open_events = {}
    for group, addrs in counter_groups().items():
        last = COUNT_PHASES[group][1]
        sure = dict.fromkeys(addrs, 0)
        either = []
        for phase0, add in events:
            if read_clock is not None and phase0 + last >= read_clock:
                continue
            outcomes = {counted_after_clear(phase0, clock, group) for clock in clear_clocks}
            if outcomes == {True}:
                for addr in addrs:
                    sure[addr] += add[addr]
            elif outcomes != {False} and any(add[addr] for addr in addrs):
                either.append((phase0, add))

        # each open event counted whole or not at all
        sets = []
        for pick in itertools.product((0, 1), repeat=len(either)):
            sets.append({addr: sure[addr] + sum(taken * add[addr] for taken, (_, add) in zip(pick, either))
                         for addr in addrs})
        options[group] = sets
        open_events[group] = [phase0 for phase0, _ in either]
    return options, open_events


def clear_mismatch(sets, got):
    """Where the counters read (got) differ from the first allowed set, or [] when they
    match any of the sets."""
    if any(all(got[addr] == value for addr, value in values.items()) for values in sets):
        return []
    want = sets[0]
    return [f"{addr:#06x} reads {got[addr]}, model {want[addr]}" for addr in sorted(want) if got[addr] != want[addr]]


# LIVE LANE SETTINGS
# LANE_ENABLE and SLOT are taken by each event at its phase 74. A write that
# completes by phase 72 applies to the event, one from phase 75 on to the next.
LIVE_TAKE_SURE = 72
LIVE_TAKE_LATE = 75


def live_values(writes, phase0, initial):
    """Values a live register may hold for the event with phase 0 at phase0.

    writes holds (clock at which the write completed, value) in order.
    """
    def value_at(clock):
        value = initial
        for done, new in writes:
            if done <= clock:
                value = new
        return value
    return {value_at(phase0 + clock) for clock in range(LIVE_TAKE_SURE, LIVE_TAKE_LATE)}
