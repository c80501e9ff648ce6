import json
import sys
from dataclasses import fields, is_dataclass
from pathlib import Path

import cocotb

from forward.forward_bench import Sessions, by_sender, records_by_bcid, record_jets, record_pairs, require
from vymodel import clusters, convert
from vymodel.record import EG_WORD0, FORMAT_LSB, REC_FORMAT, TAU_WORD0
from vytb.scenario import LONG

CASES = Path(__file__).resolve().parents[2] / "cases"
CASE_FILE = CASES / "v11_decisions.json"
LEAD_IN = 8
LUT = 0x4000
FORWARD_ETA_SCALE = [300, 280, 260, 240, 240, 260, 280, 300]
FORWARD_CALIB_BIN = [0, 0, 1, 1, 14, 14, 15, 15]


def load_case():
    case = json.loads(CASE_FILE.read_text())
    sys.path.insert(0, str(CASES))
    import gen_v11_decisions as generator
    return case, generator


def fill(target, values):
    """Copy a dictionary of version 1.1 settings into a settings object of the same layout."""
    for name, value in values.items():
        current = getattr(target, name)
        if isinstance(current, list) and current and is_dataclass(current[0]):
            for element, element_values in zip(current, value):
                fill(element, element_values)
        else:
            setattr(target, name, value)


def v12_settings(case):
    old = convert.v11_default()
    fill(old, case["settings"])
    # settings added after version 1.1 keep their reset values, which no item uses
    missing = (({f.name for f in fields(old)} - set(case["settings"]))
               - {"seed_row_min", "seed_row_max", "trijet_window", "jet_mht_cond", "rho_cap", "pu_mode",
                  "rho_jet_area", "rho_eg_area", "rho_tau_area"})
    require(not missing, f"case settings lack {sorted(missing)}")
    return convert.settings_from_v11(old, FORWARD_ETA_SCALE, FORWARD_CALIB_BIN)


def half(words, first, index):
    return (words[first + index // 2] >> (32 * (index % 2))) & 0xFFFFFFFF


def compare_v11(words, decision, event):
    """Differences of one record and decision from the version 1.1 values, rows moved by 4."""
    shift = convert.V11_ROW_SHIFT
    diffs = []
    if (decision.items, decision.accept) != (event["fired"], event["accept"]):
        diffs.append(f"decision items {decision.items:#x} accept {decision.accept}, version 1.1 "
                     f"{event['fired']:#x} {event['accept']}")
    got_jets = [(j.valid, j.sat, j.row, j.phi, j.et) for j in record_jets(words)]
    want_jets = [(v, s, r + shift if v else 0, p, e) for v, s, r, p, e in event["jets"]]
    if got_jets != want_jets:
        diffs.append(f"jets {got_jets}, version 1.1 moved {want_jets}")
    got_pairs = record_pairs(words)
    want_pairs = list(zip(event["pair_deta"], event["pair_code"]))
    bad = [p for p in range(66) if got_pairs[p] != want_pairs[p]]
    if bad:
        diffs.append(f"{len(bad)} pairs differ, first {bad[0]}: {got_pairs[bad[0]]}, version 1.1 {want_pairs[bad[0]]}")
    if words[8] & 0xFFFFF != event["ht"]:
        diffs.append(f"HT {words[8] & 0xFFFFF}, version 1.1 {event['ht']}")
    counts = [(words[12] >> (7 * w)) & 0x7F for w in range(8)]
    if counts != event["win_count"] or words[11] & 0xFFFFFF != event["max_code"]:
        diffs.append(f"windows {counts} max {words[11] & 0xFFFFFF:#x}, version 1.1 {event['win_count']} "
                     f"{event['max_code']:#x}")
    for name, first, found_lsb in (("eg", EG_WORD0, 10), ("tau", TAU_WORD0, 0)):
        got = []
        for index in range(clusters.N_LIST):
            c = clusters.candidate_from_word(half(words, first, index))
            got.append(None if c is None else [c.row - shift, c.phi, c.et, int(c.sat), int(c.iso)])
        if got != event[f"{name}_list"]:
            diffs.append(f"{name} list rows less 4 {got}, version 1.1 {event[name + '_list']}")
        found = (words[0] >> found_lsb) & 0x3FF
        if found != event[f"{name}_found"]:
            diffs.append(f"{name} found {found}, version 1.1 {event[name + '_found']}")
    fmt = (words[0] >> FORMAT_LSB) & 0xF
    if fmt != REC_FORMAT:
        diffs.append(f"record format {fmt}, expected {REC_FORMAT}")
    return diffs


@cocotb.test()
async def test_v11_menu_converted(dut):
    """DR16: a version 1.1 menu converted by the interface's rule gives, on central events, the decisions,
    jets, pairs, sums and candidates of the released version 1.1 model, rows moved by 4."""
    case, generator = load_case()
    require(case["model_commit"].startswith("5923c90") and case["rows"] == convert.V11_ROWS, "case file")
    events = case["events"]
    raws = []
    for event in events:
        raw = generator.event_towers(case["seed"], event["index"])
        assert generator.towers_crc(raw) == event["towers_crc32"], \
            f"event {event['index']}: tower draw differs from the case file (regenerate it)"
        raws.append(convert.towers_from_v11(raw).astype("uint16"))
    settings = v12_settings(case)
    require(settings.seed_row_min == 4 and settings.seed_row_max == 59, "seed rows of the conversion")

    async def program_lut(tb):
        for eta_bin, et_bin, mult, offset in case["lut"]:
            await tb.write(LUT + 256 * eta_bin + 8 * et_bin, mult)
            await tb.write(LUT + 256 * eta_bin + 8 * et_bin + 4, offset & 0xFFFF)

    def with_lut(model):
        for eta_bin, et_bin, mult, offset in case["lut"]:
            model.backend.lut.set(eta_bin, et_bin, mult, offset)

    runs = Sessions(dut, backpressure=0.1)
    n = LEAD_IN + (4 if LONG else 2) * len(events)
    result = await runs.run(settings, lambda k: raws[k % len(raws)], n, setup=program_lut, prepare_model=with_lut)
    tb = runs.sc.tb
    records = records_by_bcid(tb)
    decisions = {d.bcid: d for d in tb.decisions.seen}
    checked = set()
    errors = []
    for k, exp in sorted(by_sender(result).items()):
        event = events[k % len(events)]
        if exp.bcid not in records:
            errors.append(f"event {k}: no record")
            continue
        for text in compare_v11(records[exp.bcid], decisions[exp.bcid], event):
            errors.append(f"event {k} (case event {event['index']}): {text}")
        checked.add(event["index"])
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} differences from the version 1.1 results"
    require(checked == {e["index"] for e in events}, f"case events checked {sorted(checked)}")
    dut._log.info(f"{len(by_sender(result))} events match the version 1.1 results of commit "
                  f"{case['model_commit'][:7]} for case events {sorted(checked)}")
