import cocotb
import numpy as np

from forward.forward_bench import Sessions, Towers, always_settings, by_sender, forward_random_towers, require, sent
from vymodel import clusters, regs, towers
from vymodel.geometry import is_forward
from vytb.clock import cycle
from vytb.scenario import LONG, lock_skew, seed, spread_skews
from vytb.top import ON_TIME_LATE, LaneFrame, assert_clean, check_counters, check_run

LEAD_IN = 8
MASK_WINDOW = 0x2000
HOT_WINDOW = 0x8000


def mask_addr(row, word):
    return MASK_WINDOW + 16 * row + 4 * word


def hot_addr(row, phi):
    return HOT_WINDOW + 512 * row + 4 * phi


# CONDITIONING IN FORWARD ROWS
MANUAL = [(0, 5), (1, 71), (62, 0), (63, 40), (30, 30)]
HOT = [(2, 20), (61, 50)]
STUCK_SAT = (63, 10)
PARITY = [(0, 33), (63, 63), (3, 2), (60, 44)]
CRC_LANE = 3          # phi 6 and 7
LATE_LANE = 20        # phi 40 and 41


@cocotb.test()
async def test_forward_tower_conditioning(dut):
    """Hot towers, manual masks, parity errors, saturation and zeroed lanes in the forward rows, with the
    mask and hot-tower windows read back over APB for forward rows."""
    n = 90 if LONG else 30
    runs = Sessions(dut, backpressure=0.1, budget=8000 + 81 * (n + 30))
    sc = runs.sc
    tb = sc.tb
    rng = np.random.default_rng(seed() * 131 + 5)
    s = always_settings()
    s.hot_enable = 1
    s.hot_threshold = 600
    s.hot_rise = 40
    s.hot_fall = 10
    s.hot_mask_level = 150
    s.hot_release_level = 60
    s.zs_threshold = 8
    s.item[1].use_veto, s.item[1].veto_mask = 1, towers.QF_AUTO_MASKED
    s.jet_cond[0].eta_max = 3
    s.item[2].use_jet, s.item[2].jet_sel, s.item[2].jet_min = 1, 0, 1
    words = {}
    for row, phi in MANUAL:
        words[(row, phi // 32)] = words.get((row, phi // 32), 0) | 1 << (phi % 32)

    async def write_masks(bench):
        for (row, word), bits in words.items():
            await bench.write(mask_addr(row, word), bits)

    def towers_of(k):
        raw = forward_random_towers(rng, forward_share=0.8).astype(np.int64)
        t = Towers()
        t.put(*HOT[0], 900).put(*HOT[1], 800).put(*STUCK_SAT, 0, sat=True)
        for row, phi in MANUAL:
            t.put(row, phi, 700)
        if 16 < k < 22:
            t.put(*HOT[0], 3)
        special = t.words().astype(np.int64)
        chosen = np.zeros(raw.shape, dtype=bool)
        for row, phi in HOT + [STUCK_SAT] + MANUAL:
            chosen[row, phi] = True
        raw = np.where(chosen, special, raw)
        if k % 3 == 0:
            for row, phi in PARITY:
                raw[row, phi] ^= 1 << 15
        return raw.astype(np.uint16)

    skews = spread_skews(rng)
    locked = lock_skew(skews)
    late_skew = locked + ON_TIME_LATE + 1

    def lane_frame(k, lane):
        if lane == CRC_LANE and k % 4 == 1:
            return LaneFrame(skew=skews[lane], error="crc")
        if lane == LATE_LANE and k == 12:
            return LaneFrame(skew=late_skew)
        return LaneFrame(skew=skews[lane])

    await sc.start(s)
    await write_masks(tb)
    sc.base = cycle() + 30
    sc.send(n, lane_frame, towers_of=towers_of)
    await sc.run_at(0, 5)
    await tb.wait_cycle(sc.phase0(19) + 30)
    cleared = await tb.write(regs.HOT_CLEAR, 1)
    await tb.drain()

    def with_manual(model):
        for row, phi in MANUAL:
            model.manual[row, phi] = True
        model.hot_clears = [cleared]
    result = check_run(tb, prepare_model=with_manual)
    if not result.errors:
        result.errors += await check_counters(tb, result)
    assert_clean(dut, result)
    result.n_sent = sc.n_sent

    events = sent(result)
    offsets = {exp.phase0 - sc.phase0(k) for k, exp in by_sender(result).items()}
    require(offsets == {locked}, f"phase 0 {sorted(offsets)} clocks after the nominal header")
    flags = [exp.front.quality_flags for exp in events]
    require(any(f & towers.QF_AUTO_MASKED for f in flags), "no event with an auto-masked tower")
    require(any(f & towers.QF_PARITY for f in flags), "no parity error")
    require(any(f & towers.QF_SATURATED for f in flags), "no saturated tower")
    require(any(f & towers.QF_CRC for f in flags), "no CRC error")
    require(any(f & towers.QF_LATE for f in flags), "no late lane")
    require(any(exp.verdicts[CRC_LANE] == towers.CRC for exp in events), "CRC lane never zeroed")
    forward_cond = [exp.cond.et[[0, 1, 2, 3, 60, 61, 62, 63]] for exp in events]
    require(all((et[:, 2 * CRC_LANE:2 * CRC_LANE + 2] == 0).all() for et, exp in zip(forward_cond, events)
                if exp.verdicts[CRC_LANE] == towers.CRC), "zeroed lane left forward towers")
    model = result.model
    require(model.hot.mask[HOT[1]], f"hot tower {HOT[1]} not masked at the end")
    for row, phi in HOT + [STUCK_SAT, (0, 0), (63, 71)]:
        got = await tb.read(hot_addr(row, phi))
        want = int(model.hot.count[row, phi]) | int(model.hot.mask[row, phi]) << 8
        assert got == want, f"hot memory ({row}, {phi}) reads {got:#x}, model {want:#x}"
    for (row, word), bits in words.items():
        got = await tb.read(mask_addr(row, word))
        assert got == bits, f"mask word ({row}, {word}) reads {got:#x}, wrote {bits:#x}"
    dut._log.info(f"{len(events)} events, parity errors {sum(e.cond.parity_errors for e in events)}, "
                  f"auto-mask flags {''.join(str(int(bool(f & towers.QF_AUTO_MASKED))) for f in flags)}")


# CLUSTERS BESIDE THE FORWARD ROWS
CENTRAL_BINS = (1, 14)   # eta bins of rows 4 and 59 in the reset map
ISO_THRESHOLD = 20


def cluster_towers():
    t = Towers()
    t.put(1, 10, 200).put(62, 30, 200)                      # forward seeds
    t.put(3, 60, 150).put(4, 61, 60)                        # central tower beside a larger forward one
    t.put(4, 50, 100).put(3, 50, 40).put(2, 51, 30)         # e/gamma with forward neighbours
    t.put(59, 20, 120).put(60, 20, 50).put(62, 22, 25)      # tau with forward towers in its window
    t.put(30, 40, 80)                                       # isolated central seed
    return t


@cocotb.test()
async def test_forward_cluster_seeds(dut):
    """Forward rows seed no e/gamma or tau candidate and add nothing to the found counts, while their
    towers block central seeds and count in the candidate ET and isolation sums."""
    runs = Sessions(dut)
    s = always_settings()
    s.eg_seed_threshold = 20
    s.tau_seed_threshold = 30
    s.eg_cond[0].iso = 1
    s.tau_cond[0].iso = 1
    terms = [dict(use_eg=1, eg_sel=0, eg_min=1), dict(use_tau=1, tau_sel=0, tau_min=1),
             dict(use_eg=1, eg_sel=1, eg_min=4), dict(use_tau=1, tau_sel=1, tau_min=4)]
    for item, fields in zip(s.item[1:], terms):
        for name, value in fields.items():
            setattr(item, name, value)
    require([s.calib_bin[4], s.calib_bin[59]] == list(CENTRAL_BINS), "calibration bins of rows 4 and 59")

    async def write_tables(bench):
        for kind in (clusters.EG, clusters.TAU):
            for eta_bin in CENTRAL_BINS:
                for et_bin in range(clusters.N_ISO_BINS):
                    await bench.write_iso(kind, eta_bin, et_bin, ISO_THRESHOLD)

    words = cluster_towers().words()
    result = await runs.run(s, lambda k: words, LEAD_IN + (6 if LONG else 2), setup=write_tables)
    require(sent(result), "no event decided")
    for exp in sent(result):
        found = exp.result.clusters
        eg = {(c.row, c.phi): c for c in found.eg_list if c is not None}
        tau = {(c.row, c.phi): c for c in found.tau_list if c is not None}
        require(not any(is_forward(row) for row, _ in list(eg) + list(tau)), "forward candidate listed")
        require((4, 61) not in eg and (4, 61) not in tau, "central tower beside a larger forward one seeded")
        require(found.eg_found == len(eg) and found.tau_found == len(tau),
                f"found counts {found.eg_found} {found.tau_found} for lists of {len(eg)} and {len(tau)}")
        egc = eg.get((4, 50))
        require(egc is not None and egc.et == 140 and egc.iso_sum == 30 and not egc.iso,
                f"e/gamma candidate beside the boundary {egc}")
        tauc = tau.get((59, 20))
        require(tauc is not None and tauc.et == 170 and tauc.iso_sum == 25 and not tauc.iso,
                f"tau candidate beside the boundary {tauc}")
        require(eg[(30, 40)].iso, "central e/gamma candidate away from the boundary not isolated")
    last = sent(result)[-1].result
    dut._log.info(f"e/gamma {sorted((c.row, c.phi, c.et, c.iso) for c in last.clusters.eg_list if c)}, tau "
                  f"{sorted((c.row, c.phi, c.et, c.iso) for c in last.clusters.tau_list if c)}, "
                  f"found {last.clusters.eg_found} {last.clusters.tau_found}, items {hex(last.fired)}")
