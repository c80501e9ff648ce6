import math
import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from vymodel.settings import Settings, SETTINGS_W, pack_banks, field_offsets, GLOBAL_BUCKET
from vymodel import calib, mass, sums, menu, throttle, record
from vymodel.sort import Jet, jet_list, EMPTY
from vymodel.clusters import Candidate


# SETTINGS
def test_settings_width_and_round_trip():
    assert SETTINGS_W == 10548
    rng = random.Random(3)
    s = Settings()
    assert Settings.unpack(s.pack()) == s
    value = rng.getrandbits(SETTINGS_W)
    assert Settings.unpack(value).pack() == value
    both = pack_banks(Settings(), Settings.unpack(value))
    assert both >> SETTINGS_W == value


def test_settings_field_offsets_cover_every_bit():
    spans = sorted(field_offsets().values())
    position = 0
    for lsb, width in spans:
        assert lsb == position
        position += width
    assert position == SETTINGS_W
    lsb, width = field_offsets()["eta_scale[63]"]
    assert lsb + width == SETTINGS_W
    assert field_offsets()["rule[0].window"] == (0, 12)


def _package_leaves(typ, base, name, out):
    from vytb import svpack
    if isinstance(typ, svpack.Struct):
        shift = base + typ.width
        for field, sub in typ.fields:
            shift -= sub.width
            _package_leaves(sub, shift, f"{name}.{field}" if name else field, out)
    elif isinstance(typ, svpack.Array):
        for index in range(typ.count):
            _package_leaves(typ.elem, base + index * typ.elem.width, f"{name}[{index}]", out)
    else:
        out[name] = (base, typ.width)
    return out


def test_settings_mirror_package():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests" / "top"))
    from vytb import svpack
    pkg = svpack.package()
    assert pkg["settings_t"].width == SETTINGS_W
    assert _package_leaves(pkg["settings_t"], 0, "", {}) == field_offsets()
    s = Settings()
    assert (s.eg_had_frac_max, s.eg_fg_veto, s.eg_seed_threshold, s.tau_seed_threshold) == (7, 0, 0, 0)
    for cond in s.eg_cond + s.tau_cond:
        assert (cond.et, cond.eta_min, cond.eta_max, cond.iso) == (0, 0, 63, 0)
    item = s.item[0]
    assert (item.use_eg, item.eg_sel, item.eg_min, item.use_tau, item.tau_sel, item.tau_min) == (0,) * 6
    # EG_COND reset 0x3F000000 holds ETA_MAX 63 in bits 29:24
    assert (0x3F000000 >> 24) & 0x3F == s.eg_cond[0].eta_max


def test_cfg_error_depth_rule():
    s = Settings()
    s.cost_base, s.cost_per_tower = 1500, 0
    for b in s.bucket:
        b.credit, b.depth = 12, 1511
    assert s.cfg_error() == 0
    s.bucket[GLOBAL_BUCKET].depth = 1510
    assert s.cfg_error() == 1 << GLOBAL_BUCKET
    s.cost_per_tower = 1
    assert s.cfg_error() == (1 << 33) - 1


# CALIBRATION
def test_et_bins_and_edges():
    edges = calib.bin_edges()
    assert len(edges) == 32 and edges[-1] == 98304
    for b, lo in enumerate(edges):
        assert calib.et_bin(lo) == b
        if lo:
            assert calib.et_bin(lo - 1) == b - 1
    assert calib.et_bin((1 << 17) - 1) == 31


def test_calibration_identity_clamp_and_bypass():
    lut = calib.CalibLut()
    assert lut.calibrate(82782, False, 3) == (0xFFFF, True)
    assert lut.calibrate(65535, False, 3) == (65535, False)
    assert lut.calibrate(17, True, 3) == (0xFFFF, True)
    lut.set(3, calib.et_bin(100), 2048 + 512, -300)
    assert lut.calibrate(100, False, 3) == (0, False)
    assert lut.calibrate(127, False, 3) == (17, False)


# SORT
def test_jet_list_order_and_padding():
    jets = [Jet(1, 0, 5, 10, 100), Jet(1, 0, 4, 20, 100), Jet(1, 0, 4, 3, 100), Jet(1, 1, 9, 9, 200)]
    out = jet_list(jets)
    assert [(j.row, j.phi) for j in out[:4]] == [(9, 9), (4, 3), (4, 20), (5, 10)]
    assert out[4:] == [EMPTY] * 8
    assert Jet.from_word(jets[3].word()) == jets[3]


# SUMS
def test_trig_tables_and_single_jet():
    for p in range(72):
        assert abs(math.hypot(sums.COS_TABLE[p], sums.SIN_TABLE[p]) - 65536) < 1.0
        assert -(1 << 17) <= sums.COS_TABLE[p] < (1 << 17)
    s = Settings()
    out = sums.energy_sums([Jet(1, 0, 10, 0, 1000)] + [EMPTY] * 11, s)
    assert out.ht == 1000
    assert abs(out.mht_x + 1000 * math.cos(math.radians(2.5))) <= 1
    assert abs(out.mht_y + 1000 * math.sin(math.radians(2.5))) <= 1
    assert out.ht_pass == 0 and out.mht_pass == 0


def test_sums_extremes_fit():
    s = Settings()
    jets = [Jet(1, 1, r, 0, 0xFFFF) for r in range(12)]
    out = sums.energy_sums(jets, s)
    assert out.ht == 12 * 0xFFFF


# MASSES
def test_mass_against_float64_every_separation():
    rng = random.Random(7)
    worst = 0.0
    for deta in range(96):
        for dphi in range(37):
            if deta < 5 and dphi < 5:
                continue
            for _ in range(20):
                a, b = rng.randint(1, 0xFFFF), rng.randint(1, 0xFFFF)
                got = mass.decode(mass.m2_code(a, b, deta, dphi))
                ref = mass.m2_float(a, b, deta, dphi)
                worst = max(worst, abs(got - ref) / ref)
    assert worst < 2.0**-11, worst


def test_mass_dr8_case_and_extremes():
    got = mass.decode(mass.m2_code(40, 30, 0, 5))
    ref = mass.m2_float(40, 30, 0, 5)
    assert abs(ref - 224.86) < 0.01
    assert abs(got - ref) / ref < 2.0**-11
    assert mass.m2_code(0, 30, 3, 5) == 0
    assert mass.m2_code(1, 1, 1, 0) >> 18 >= 1
    top = mass.m2_code(0xFFFF, 0xFFFF, 95, 36)
    assert (top >> 18) <= 62 and top != mass.CODE_SATURATED


def test_codes_order_as_values():
    rng = random.Random(11)
    samples = []
    for _ in range(4000):
        a, b = rng.randint(1, 0xFFFF), rng.randint(1, 0xFFFF)
        d, p = rng.randint(0, 95), rng.randint(0, 36)
        if d == 0 and p == 0:
            continue
        c = mass.m2_code(a, b, d, p)
        samples.append((c, mass.decode(c)))
    samples.sort()
    values = [v for _, v in samples]
    assert values == sorted(values)


def test_pair_masses_windows_and_invalid():
    s = Settings()
    s.window[1].deta_low = 10
    jets = [Jet(1, 0, 0, 0, 500), Jet(1, 0, 20, 36, 400), Jet(1, 1, 55, 71, 50)] + [EMPTY] * 9
    out = mass.pair_masses(jets, s)
    assert out.code[mass.PAIRS.index((0, 2))] == mass.CODE_SATURATED
    # rows 0 and 55 sit at positions 4 and 75
    assert out.deta[mass.PAIRS.index((0, 2))] == 71
    assert out.code[mass.PAIRS.index((0, 3))] == 0 and out.deta[mass.PAIRS.index((0, 3))] == 0
    assert out.max_code == mass.CODE_SATURATED
    assert out.win_count[0] == 3 and out.win_count[1] == 3
    assert mass.delta_phi(0, 71) == 1


# MENU
@pytest.mark.parametrize("ratio", [256, 257, 384, 640, 1000, 25600 + 77])
def test_prescaler_rate(ratio):
    m = menu.Menu()
    events = ratio * 7
    passes = sum(m.prescale(0, ratio) for _ in range(events))
    assert passes == 7 * 256


def test_prescaler_below_one_acts_as_one():
    m = menu.Menu()
    assert all(m.prescale(0, 10) for _ in range(50))


# THROTTLE
def _one_item_settings(cost=1500, credit=12, depth=1511):
    s = Settings()
    s.cost_base = cost
    for b in s.bucket:
        b.credit, b.depth = credit, depth
    return s


def test_accept_every_125_ticks():
    s = _one_item_settings()
    t = throttle.Throttle()
    accepts = [k for k in range(2000) if t.event(1, 0, False, s).accept]
    gaps = set(np.diff(accepts))
    assert accepts[0] == 124 and gaps == {125}


def test_bucket_bounds_and_bytes():
    rng = random.Random(5)
    s = _one_item_settings(cost=300, credit=40, depth=900)
    s.cost_per_tower = 2
    t = throttle.Throttle()
    spent = []
    for _ in range(3000):
        zs = rng.choice([0, 10, 100, 300])
        d = t.event(rng.getrandbits(32), zs, rng.random() < 0.1, s)
        for b in range(33):
            assert 0 <= d.levels_after[b] <= s.bucket[b].depth
        spent.append(d.cost if d.accept else 0)
    prefix = np.concatenate([[0], np.cumsum(spent)])
    for span in (1, 2, 7, 50, 400):
        assert (prefix[span:] - prefix[:-span]).max() <= 40 * span + 900


def test_trigger_rule_window():
    s = _one_item_settings(cost=0, credit=0, depth=0)
    s.rule[0].enable, s.rule[0].max_accepts, s.rule[0].window = 1, 2, 5
    t = throttle.Throttle()
    got = [t.event(1, 0, False, s).accept for _ in range(15)]
    assert got == [True, True, False, False, False] * 3


def test_veto_causes():
    s = _one_item_settings(cost=10, credit=0, depth=100)
    t = throttle.Throttle()
    d = t.event(1, 0, True, s)
    assert not d.accept and d.veto == 0b1101
    d = t.event(0, 0, True, s)
    assert d.veto == 0


# RECORD
def test_record_layout():
    jets = [Jet(1, 0, 3, 71, 1234)] + [EMPTY] * 11
    z = sums.Sums(ht=5, mht_x=-1, mht_y=-2, mht2=5, ht_pass=1, mht_pass=2)
    m = mass.Masses()
    m.win_count = list(range(8))
    w = record.record_words(0xABC, 0x1234, True, True, 0x8001, (1 << 35) | 1, jets, z, m, 0xF, 0x3, 0b1010)
    assert len(w) == 60
    assert w[0] == 0xA5ABC1234C000000 | (4 << 20)
    assert w[47:] == [0] * 13
    assert w[2] & 0xFFFFFFFF == (1 << 31) | (3 << 24) | (71 << 16) | 1234
    assert (w[8] >> 32) == (1 << 21) - 1
    assert w[12] >> 7 & 0x7F == 1 and w[12] >> 49 == 7
    assert w[13] == 0x3 | (1 << 32) | (0b1010 << 33)
    # candidates and found counts
    eg = [Candidate(55, 71, 16383, 1, 1), Candidate(0, 1, 2, 0, 0)] + [None] * 10
    tau = [None] * 11 + [Candidate(7, 9, 9207, 0, 1)]
    w = record.record_words(0xABC, 0x1234, False, False, 0, 0, jets, z, m, 0, 0, 0, eg, tau, 1023, 5)
    assert w[0] == 0xA5ABC12340000000 | (4 << 20) | (1023 << 10) | 5
    assert w[47] == 0xF7C73FFF | (0x80010002 << 32)
    assert w[48:53] == [0] * 5
    assert w[53:58] == [0] * 5
    assert w[58] == (0x87890000 | 9207) << 32


# REGISTER MAP
def test_staging_round_trip_and_masks():
    from vymodel import regs
    rng_ = random.Random(9)
    for _ in range(10):
        s = Settings.unpack(rng_.getrandbits(SETTINGS_W))
        words = regs.staging_words(s)
        assert regs.settings_from_staging(words) == s
        masks = regs.staging_masks()
        assert all(value & ~masks[addr] == 0 for addr, value in words.items())
    # 8 more rows of ETA_SCALE and CALIB_BIN, SEED_ROW_MIN and SEED_ROW_MAX, the topology registers,
    # RHO_CAP, PU_MODE and the three area tables
    assert len(regs.staging_masks()) == 360 + 2 * 8 + 2 + 2 + 2 + 32 + 16 + 32 + 16 + 8 + 2 + 3 * 64
    assert regs.region(0x138C) is None and regs.region(0x140C) == "staging"
    assert regs.region(regs.lut_addr(15, 31, 1)) == "lut"
    assert regs.lut_table_addr(15, 31, 1) == (regs.lut_addr(15, 31, 1) - 0x4000) >> 2


# BACK END AS A WHOLE
def test_backend_event_and_record():
    from vymodel.backend import Backend
    from vymodel.types import EventFront, Candidate
    s = Settings()
    s.cost_base = 100
    for b in s.bucket:
        b.credit, b.depth = 100, 1000
    s.item[0].use_jet, s.item[0].jet_sel, s.item[0].jet_min = 1, 0, 2
    s.jet_cond[0].et = 50
    s.window[0].m2_low = mass.m2_code(1, 1, 1, 0)
    back = Backend()
    front = EventFront(bcid=7, event_num=3, quality_flags=0x80, quality_lanes=1 << 35, zs_count=0,
                       candidates=[Candidate(0, 0, 82782, False), Candidate(10, 36, 60, False),
                                   Candidate(30, 10, 40, True), Candidate(55, 71, 49, False)])
    out = back.event(front, s, busy=False)
    assert [j.et for j in out.jets[:4]] == [0xFFFF, 0xFFFF, 60, 49]
    assert out.jets[0].sat and out.jets[0].row == 0
    assert out.jets[1].row == 30
    assert out.fired == 1 and out.accept and out.veto == 0
    assert out.masses.win_count[0] == 6
    words = out.record(drop=True)
    assert len(words) == 60 and (words[0] >> 27) & 1 and (words[13] >> 32) & 1
    assert words[0] & 0xFFFFF == 0 and words[47:59] == [0] * 12
    assert (words[0] >> 20) & 0xF == 4
    assert words[1] >> 48 == 0x80
    busy = back.event(front, s, busy=True)
    assert not busy.accept and busy.veto == 1


def test_lut_window_fields():
    lut = calib.CalibLut()
    lut.write_field(4, 9, 1, 0xFFFF8000)
    lut.write_field(4, 9, 0, 0xFFFC0800)
    assert lut.entry(4, 9) == calib.Entry(0x800, -32768)
    assert lut.read_field(4, 9, 1) == 0x8000


def test_mass_tables_match_exact_arithmetic():
    import mpmath
    mpmath.mp.prec = 200
    for d in range(1, 96):
        a = mpmath.cosh(mpmath.mpf("0.087") * d) - 1
        e = int(mpmath.floor(mpmath.log(a * 2**26, 2))) - 17
        m = min(int(mpmath.floor(a * mpmath.mpf(2) ** (26 - e) + mpmath.mpf("0.5"))), (1 << 18) - 1)
        assert mass.COSH_A26[d] == m << e, d
    for p in range(37):
        b = (1 - mpmath.cos(mpmath.pi * 5 * p / 180)) * 65536
        assert mass.COS_B16[p] == int(mpmath.floor(b + mpmath.mpf("0.5"))), p
    for p in range(72):
        c = 65536 * mpmath.cos(2 * mpmath.pi * (p + mpmath.mpf("0.5")) / 72)
        s = 65536 * mpmath.sin(2 * mpmath.pi * (p + mpmath.mpf("0.5")) / 72)
        assert sums.COS_TABLE[p] == int(mpmath.floor(c + mpmath.mpf("0.5")))
        assert sums.SIN_TABLE[p] == int(mpmath.floor(s + mpmath.mpf("0.5")))
