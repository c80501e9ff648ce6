import os
import random
import re
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotb.utils import get_sim_time

ROOT = Path(__file__).resolve().parents[4]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from vymodel import geometry  # noqa: E402
from vymodel.settings import Settings, SETTINGS_W  # noqa: E402
from vymodel.sort import Jet, EMPTY  # noqa: E402
from vymodel.sums import Sums  # noqa: E402
from vymodel.mass import Masses  # noqa: E402
from vytb import svpack  # noqa: E402
from vytb.svpack import pack_unit_banks  # noqa: E402,F401

CLOCK_NS = 2.772
N_JETS = 12
N_PAIRS = 66
N_WINDOWS = 8


# GEOMETRY
def _package_positions():
    """Row positions of the package's eta_position(), read from its case items."""
    text = (ROOT / "rtl" / "pkg" / "vy_pkg.sv").read_text()
    body = re.search(r"function automatic eta_pos_t eta_position\b(.*?)endfunction", text, re.S)
    if body is None:
        raise RuntimeError("eta_position() not found in the package")
    items = {int(r): int(v) for r, v in re.findall(r"(\d+)\s*:\s*return\s+eta_pos_t'\((\d+)\)", body.group(1))}
    default = re.search(r"default\s*:\s*return\s+eta_pos_t'\(row\s*\+\s*(\d+)\)", body.group(1))
    if default is None or not items:
        raise RuntimeError("eta_position() of the package not in the form of a case on the row")
    return [items.get(r, r + int(default.group(1))) for r in range(PKG_PARAMS["N_ROWS"])]


PKG_PARAMS = svpack.package().params
N_ROWS = PKG_PARAMS["N_ROWS"]
N_PHI = PKG_PARAMS["N_PHI"]
N_FWD_ROWS = PKG_PARAMS["N_FWD_ROWS"]
ROW_LAST = N_ROWS - 1
ROW_CENTRAL_FIRST = N_FWD_ROWS
ROW_CENTRAL_LAST = N_ROWS - N_FWD_ROWS - 1
FORWARD_ROWS = list(range(ROW_CENTRAL_FIRST)) + list(range(ROW_CENTRAL_LAST + 1, N_ROWS))
N_TOWERS = N_ROWS * N_PHI
DETA_W = PKG_PARAMS["DETA_W"]
DETA_MAX = PKG_PARAMS["DETA_MAX"]
ETA_POS = _package_positions()
ETA_STEP = 0.087
ETA_CENTRE = 51.5   # position of eta 0


def check_geometry():
    """The model and the package must describe the same grid, or no expected value can be trusted."""
    pairs = {"N_ROWS": (geometry.N_ROWS, N_ROWS), "N_FWD_ROWS": (geometry.N_FWD_ROWS, N_FWD_ROWS),
             "DETA_W": (geometry.DETA_W, DETA_W), "DETA_MAX": (geometry.DETA_MAX, DETA_MAX),
             "ETA_POS": (list(geometry.ETA_POS), ETA_POS)}
    wrong = {k: v for k, v in pairs.items() if v[0] != v[1]}
    assert not wrong, f"model and package differ (model, package): {wrong}"
    assert max(ETA_POS) - min(ETA_POS) == DETA_MAX, "DETA_MAX is not the span of the row positions"


check_geometry()


def row_eta(row):
    """Centre eta of a row, float64, from the package positions."""
    return ETA_STEP * (ETA_POS[row] - ETA_CENTRE)


def row_ctl(row, event_tag, valid=1):
    return {"valid": valid, "first": int(row == 0), "last": int(row == ROW_LAST), "row": row, "tag": event_tag}


def seed():
    return int(os.environ.get("SEED") or os.environ.get("COCOTB_RANDOM_SEED") or 1)


def rng(stream=""):
    """Random source of the run seed, separate for every named stream."""
    return random.Random(f"{seed()}:{stream}")


def long_run():
    """Long random runs are asked for with the plusarg +vy_long."""
    return "vy_long" in cocotb.plusargs or os.environ.get("VY_LONG", "0") == "1"


async def start(dut, reset_cycles=4):
    dut._log.info(f"seed {seed()}, long run {long_run()}")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    for _ in range(reset_cycles):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def reset(dut, cycles=4):
    """Reset again with the clock running."""
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


def cycle_now():
    """Index of the latest rising clock edge."""
    return round(get_sim_time(unit="ps") / round(CLOCK_NS * 1000))


async def skip(dut, n):
    """Advance n rising edges with one timer, which is far cheaper than n edge waits."""
    if n <= 0:
        return
    period = round(CLOCK_NS * 1000)
    await Timer(n * period - period // 2, unit="ps")
    await RisingEdge(dut.clk_i)


async def cycles(dut, n):
    for _ in range(n):
        await RisingEdge(dut.clk_i)


def resolved(handle):
    """Integer value of a signal, failing on X or Z."""
    value = handle.value
    if not value.is_resolvable:
        raise AssertionError(f"{handle._path} is {value}")
    return int(value)


# PACKED STRUCTS
def pack_fields(spec, values):
    out = 0
    for (name, width) in spec:
        v = values[name]
        assert 0 <= v < (1 << width), (name, v)
        out = (out << width) | v
    return out


def unpack_fields(spec, value):
    total = sum(w for _, w in spec)
    out = {}
    for name, width in spec:
        total -= width
        out[name] = (value >> total) & ((1 << width) - 1)
    return out


def pack_array(elements, width):
    """Packed array [n-1:0] with element 0 at the bottom."""
    out = 0
    for e in reversed(elements):
        assert 0 <= e < (1 << width)
        out = (out << width) | e
    return out


def unpack_array(value, count, width):
    return [(value >> (k * width)) & ((1 << width) - 1) for k in range(count)]


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


JET_SPEC = [("valid", 1), ("sat", 1), ("row", 6), ("phi", 7), ("et", 16)]
JET_W = 31
CJET_SPEC = [("valid", 1), ("sat", 1), ("phi", 7), ("et", 16)]
CJET_W = 25
CAND_SPEC = [("valid", 1), ("sat", 1), ("phi", 7), ("et", 17)]
CAND_W = 26
TAG_SPEC = [("bcid", 12), ("event_num", 16), ("bank", 1)]
TAG_W = 29
ROW_CTL_SPEC = [("valid", 1), ("first", 1), ("last", 1), ("row", 6), ("tag", TAG_W)]
SUMS_T = svpack.package()["sums_t"]
SUMS_W = SUMS_T.width
DECISION_SPEC = [("valid", 1), ("tag", TAG_W), ("accept", 1), ("fired", 32), ("eligible", 32),
                 ("veto", 4)]
QUALITY_SPEC = [("flags", 16), ("lanes", 36)]
COND_EVENT_SPEC = [("valid", 1), ("tag", TAG_W), ("quality", 52), ("zs_count", 13)]


def pack_jet(j):
    return pack_fields(JET_SPEC, j.__dict__)


def unpack_jet(v):
    return Jet(**unpack_fields(JET_SPEC, v))


def pack_jet_list(jets):
    return pack_array([pack_jet(j) for j in jets], JET_W)


def unpack_jet_list(v):
    return [unpack_jet(x) for x in unpack_array(v, N_JETS, JET_W)]


def pack_tag(bcid=0, event_num=0, bank=0):
    return pack_fields(TAG_SPEC, dict(bcid=bcid, event_num=event_num, bank=bank))


def unpack_tag(v):
    return unpack_fields(TAG_SPEC, v)


def pack_row_ctl(valid, first, last, row, tag):
    return pack_fields(ROW_CTL_SPEC, dict(valid=valid, first=first, last=last, row=row, tag=tag))


def pack_sums(s):
    return SUMS_T.pack(dict(ht=s.ht, mht_x=s.mht_x, mht_y=s.mht_y, mht2=s.mht2, ht_pass=s.ht_pass,
                            mht_pass=s.mht_pass, mht_phi=s.mht_phi, dphi_mht=list(s.dphi_mht)))


def unpack_sums(v):
    f = SUMS_T.unpack(v)
    return Sums(f["ht"], f["mht_x"], f["mht_y"], f["mht2"], f["ht_pass"], f["mht_pass"], f["mht_phi"],
                f["dphi_mht"])


MASSES_W = N_PAIRS * DETA_W + N_PAIRS * 24 + 24 + N_WINDOWS * 7


def pack_masses(m):
    v = pack_array(m.deta, DETA_W)
    v = (v << (N_PAIRS * 24)) | pack_array(m.code, 24)
    v = (v << 24) | m.max_code
    v = (v << (N_WINDOWS * 7)) | pack_array(m.win_count, 7)
    return v


def unpack_masses(v):
    win = unpack_array(v, N_WINDOWS, 7)
    v >>= N_WINDOWS * 7
    max_code = v & 0xFFFFFF
    v >>= 24
    code = unpack_array(v, N_PAIRS, 24)
    v >>= N_PAIRS * 24
    deta = unpack_array(v, N_PAIRS, DETA_W)
    return Masses(deta, code, max_code, win)


# PAIR CODES AND TRIJETS
PAIR_CODES_T = svpack.package()["pair_codes_t"]
TRIJETS_T = svpack.package()["trijets_t"]


def pack_pair_codes(valid, deta, code):
    """pair_codes_t from per-pair lists, pair 0 at the bottom of each array."""
    bits = sum(int(bool(v)) << p for p, v in enumerate(valid))
    return PAIR_CODES_T.pack(dict(valid=bits, deta=list(deta), code=list(code)))


def unpack_pair_codes(v):
    f = PAIR_CODES_T.unpack(v)
    return [(f["valid"] >> p) & 1 for p in range(N_PAIRS)], f["deta"], f["code"]


def pack_trijets(codes, win_count):
    return TRIJETS_T.pack(dict(code=list(codes), win_count=list(win_count)))


def unpack_trijets(v):
    f = TRIJETS_T.unpack(v)
    return f["code"], f["win_count"]


def unpack_decision(v):
    d = unpack_fields(DECISION_SPEC, v)
    d["tag"] = unpack_tag(d["tag"])
    return d


def pack_quality(flags, lanes):
    return pack_fields(QUALITY_SPEC, dict(flags=flags, lanes=lanes))


def pack_cond_event(tag, flags=0, lanes=0, zs_count=0, valid=1):
    return pack_fields(COND_EVENT_SPEC, dict(valid=valid, tag=tag, quality=pack_quality(flags, lanes),
                                             zs_count=zs_count))


class Failures:
    """Collects mismatches so that one run reports all of them."""

    def __init__(self, log, limit=20):
        self.log = log
        self.limit = limit
        self.count = 0

    def check(self, ok, message):
        if not ok:
            self.count += 1
            if self.count <= self.limit:
                self.log.error(message)
        return ok

    def done(self, what="mismatches"):
        assert self.count == 0, f"{self.count} {what}"
