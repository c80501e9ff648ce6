from dataclasses import dataclass, field, fields
import copy

from vymodel.geometry import DETA_MAX, DETA_W, N_PHI, N_ROWS

N_ETA_BINS = 16
ROWS_PER_ETA_BIN = N_ROWS // N_ETA_BINS
N_HT_THR = 4
N_MHT_THR = 4
N_WINDOWS = 8
N_JET_CONDS = 8
N_ITEMS = 32
N_BUCKETS = N_ITEMS + 1
GLOBAL_BUCKET = N_ITEMS
N_RULES = 4
N_CLUS_CONDS = 8
CLUS_ET_W = 14
N_TRIJET_WINDOWS = 4
N_JET_MHT_CONDS = 4
N_LIST_JETS = 12
DPHI_W = 6
DPHI_MAX = N_PHI // 2
LEAD_W = 4
TRIJET_COUNT_W = 5
RHO_CAP_W = 4
RHO_AREA_W = 16


# FIELD LAYOUT
# Each field carries its packed width, or ("array", count, element) for a
# packed array whose element count-1 sits at the top, or a nested dataclass.
def _f(width, default=0):
    return field(default=default, metadata={"width": width})


def _arr(count, element, factory):
    return field(default_factory=factory, metadata={"width": ("array", count, element)})


@dataclass
class JetCond:
    et: int = _f(16)
    eta_min: int = _f(6)
    eta_max: int = _f(6, N_ROWS - 1)


@dataclass
class Window:
    m2_low: int = _f(24)
    m2_high: int = _f(24, (1 << 24) - 1)
    deta_low: int = _f(DETA_W)
    deta_high: int = _f(DETA_W, DETA_MAX)


@dataclass
class TrijetWindow:
    m2_low: int = _f(24)
    m2_high: int = _f(24, (1 << 24) - 1)
    et_min: int = _f(16)
    deta_max: int = _f(DETA_W, DETA_MAX)


@dataclass
class JetMhtCond:
    et: int = _f(16)
    eta_min: int = _f(6)
    eta_max: int = _f(6, N_ROWS - 1)
    dphi_low: int = _f(DPHI_W)
    dphi_high: int = _f(DPHI_W, DPHI_MAX)
    lead: int = _f(LEAD_W, N_LIST_JETS)
    mht_sel: int = _f(2)


@dataclass
class ClusCond:
    et: int = _f(CLUS_ET_W)
    eta_min: int = _f(6)
    eta_max: int = _f(6, N_ROWS - 1)
    iso: int = _f(1)


@dataclass
class Item:
    use_jet: int = _f(1)
    jet_sel: int = _f(3)
    jet_min: int = _f(4)
    use_ht: int = _f(1)
    ht_sel: int = _f(2)
    use_mht: int = _f(1)
    mht_sel: int = _f(2)
    use_mass: int = _f(1)
    win_sel: int = _f(3)
    win_min: int = _f(7)
    use_veto: int = _f(1)
    veto_mask: int = _f(16)
    use_eg: int = _f(1)
    eg_sel: int = _f(3)
    eg_min: int = _f(4)
    use_tau: int = _f(1)
    tau_sel: int = _f(3)
    tau_min: int = _f(4)
    use_trijet: int = _f(1)
    trijet_sel: int = _f(2)
    trijet_min: int = _f(TRIJET_COUNT_W)
    use_jet_mht: int = _f(1)
    jet_mht_sel: int = _f(2)
    jet_mht_at_most: int = _f(1)
    jet_mht_count: int = _f(4)
    prescale: int = _f(24, 256)


@dataclass
class Bucket:
    credit: int = _f(16)
    depth: int = _f(24)


@dataclass
class Rule:
    enable: int = _f(1)
    max_accepts: int = _f(5, 1)
    window: int = _f(12, 1)


@dataclass
class Settings:
    # conditioner and hot towers
    eta_scale: list = _arr(N_ROWS, 10, lambda: [256] * N_ROWS)
    zs_threshold: int = _f(10)
    hot_enable: int = _f(1)
    hot_threshold: int = _f(10, 1000)
    hot_rise: int = _f(8, 16)
    hot_fall: int = _f(8, 1)
    hot_mask_level: int = _f(8, 128)
    hot_release_level: int = _f(8, 64)
    # jet finding and calibration
    seed_threshold: int = _f(10)
    seed_row_min: int = _f(6)
    seed_row_max: int = _f(6, N_ROWS - 1)
    calib_bin: list = _arr(N_ROWS, 4, lambda: [r // ROWS_PER_ETA_BIN for r in range(N_ROWS)])
    # event-level pile-up
    rho_cap: int = _f(RHO_CAP_W)
    pu_mode: int = _f(1)
    rho_jet_area: list = _arr(N_ROWS, RHO_AREA_W, lambda: [0] * N_ROWS)
    rho_eg_area: list = _arr(N_ROWS, RHO_AREA_W, lambda: [0] * N_ROWS)
    rho_tau_area: list = _arr(N_ROWS, RHO_AREA_W, lambda: [0] * N_ROWS)
    # electron, photon and tau candidates
    eg_had_frac_max: int = _f(3, 7)
    eg_fg_veto: int = _f(1)
    eg_seed_threshold: int = _f(10)
    tau_seed_threshold: int = _f(10)
    eg_cond: list = _arr(N_CLUS_CONDS, ClusCond, lambda: [ClusCond() for _ in range(N_CLUS_CONDS)])
    tau_cond: list = _arr(N_CLUS_CONDS, ClusCond, lambda: [ClusCond() for _ in range(N_CLUS_CONDS)])
    # sums
    ht_jet_threshold: int = _f(16)
    ht_eta_min: int = _f(6)
    ht_eta_max: int = _f(6, N_ROWS - 1)
    ht_threshold: list = _arr(N_HT_THR, 20, lambda: [(1 << 20) - 1] * N_HT_THR)
    mht2_threshold: list = _arr(N_MHT_THR, 41, lambda: [(1 << 41) - 1] * N_MHT_THR)
    # masses and menu
    window: list = _arr(N_WINDOWS, Window, lambda: [Window() for _ in range(N_WINDOWS)])
    trijet_window: list = _arr(N_TRIJET_WINDOWS, TrijetWindow,
                               lambda: [TrijetWindow() for _ in range(N_TRIJET_WINDOWS)])
    jet_cond: list = _arr(N_JET_CONDS, JetCond, lambda: [JetCond() for _ in range(N_JET_CONDS)])
    jet_mht_cond: list = _arr(N_JET_MHT_CONDS, JetMhtCond, lambda: [JetMhtCond() for _ in range(N_JET_MHT_CONDS)])
    item: list = _arr(N_ITEMS, Item, lambda: [Item() for _ in range(N_ITEMS)])
    item_mask: int = _f(N_ITEMS)
    # throttle
    cost_base: int = _f(16)
    cost_per_tower: int = _f(8)
    bucket: list = _arr(N_BUCKETS, Bucket, lambda: [Bucket() for _ in range(N_BUCKETS)])
    rule: list = _arr(N_RULES, Rule, lambda: [Rule() for _ in range(N_RULES)])

    @classmethod
    def default(cls):
        return cls()

    def copy(self):
        return copy.deepcopy(self)

    def pack(self):
        value, _ = _pack(self, type(self))
        return value

    @classmethod
    def unpack(cls, value):
        obj, _ = _unpack(value, cls, width_of(cls))
        return obj

    # THROTTLE HELPERS
    def cost(self, zs_count):
        return self.cost_base + self.cost_per_tower * zs_count

    def max_cost(self):
        return self.cost(N_ROWS * N_PHI)

    def cfg_error(self):
        """Bit b set for every bucket whose depth is below the depth rule."""
        mask = 0
        for b, bucket in enumerate(self.bucket):
            if bucket.depth < self.max_cost() - 1 + bucket.credit:
                mask |= 1 << b
        return mask


# PACKING
def width_of(kind):
    if isinstance(kind, int):
        return kind
    if isinstance(kind, tuple):
        _, count, element = kind
        return count * width_of(element)
    return sum(width_of(f.metadata["width"]) for f in fields(kind))


def _pack(value, kind):
    if isinstance(kind, int):
        if not 0 <= value < (1 << kind):
            raise ValueError(f"value {value} does not fit {kind} bits")
        return value, kind
    if isinstance(kind, tuple):
        _, count, element = kind
        if len(value) != count:
            raise ValueError(f"array of {len(value)} for {count} elements")
        out, width = 0, 0
        for index in reversed(range(count)):
            bits, w = _pack(value[index], element)
            out = (out << w) | bits
            width += w
        return out, width
    out, width = 0, 0
    for f in fields(kind):
        bits, w = _pack(getattr(value, f.name), f.metadata["width"])
        out = (out << w) | bits
        width += w
    return out, width


def _unpack(value, kind, width):
    if isinstance(kind, int):
        return value & ((1 << kind) - 1), kind
    if isinstance(kind, tuple):
        _, count, element = kind
        ew = width_of(element)
        items = [_unpack(value >> (index * ew), element, ew)[0] for index in range(count)]
        return items, count * ew
    kwargs = {}
    shift = width
    for f in fields(kind):
        fw = width_of(f.metadata["width"])
        shift -= fw
        kwargs[f.name] = _unpack(value >> shift, f.metadata["width"], fw)[0]
    return kind(**kwargs), width


SETTINGS_W = width_of(Settings)


def pack_banks(bank0, bank1):
    """Value of a settings_t [1:0] port, bank 1 in the upper half."""
    return (bank1.pack() << SETTINGS_W) | bank0.pack()


def field_offsets(kind=Settings, base=0, prefix=""):
    """Bit offset of the least significant bit of every leaf field."""
    out = {}
    shift = base + width_of(kind)
    for f in fields(kind):
        fk = f.metadata["width"]
        fw = width_of(fk)
        shift -= fw
        name = prefix + f.name
        if isinstance(fk, int):
            out[name] = (shift, fw)
        elif isinstance(fk, tuple):
            _, count, element = fk
            ew = width_of(element)
            for index in range(count):
                if isinstance(element, int):
                    out[f"{name}[{index}]"] = (shift + index * ew, ew)
                else:
                    out.update(field_offsets(element, shift + index * ew, f"{name}[{index}]."))
        else:
            out.update(field_offsets(fk, shift, name + "."))
    return out


__all__ = ["Settings", "JetCond", "Window", "ClusCond", "Item", "Bucket", "Rule", "TrijetWindow", "JetMhtCond",
           "SETTINGS_W", "pack_banks", "field_offsets", "GLOBAL_BUCKET"]
