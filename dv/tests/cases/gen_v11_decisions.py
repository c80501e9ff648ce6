#!/usr/bin/env python3
"""Write v11_decisions.json: version 1.1 results of a version 1.1 menu on central events.

The expected values come from the released version 1.1 reference model, taken
from the repository history, so that the top-level test of the converted menu
is checked against an implementation other than the current model. The tower
words of every event are drawn by event_towers() from the seed in the file,
which the test calls as well, and a CRC of each event's words guards the draw.
"""
import argparse
import dataclasses
import importlib
import json
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

import numpy as np

MODEL_COMMIT = "5923c903ad55d5c7b39b9e6ee9e84176ce0eab74"
SEED = 20161
N_EVENTS = 8
V11_ROWS = 56
N_PHI = 72
N_LANES = 36
CASE_FILE = Path(__file__).with_name("v11_decisions.json")
ROOT = Path(__file__).resolve().parents[3]

# LUT entries (eta bin, ET bin, multiplier, offset) written before the events
LUT_ENTRIES = [(bin_, et_bin, 900 + 40 * bin_ + 3 * et_bin, 7 - et_bin) for bin_ in (3, 7, 12)
               for et_bin in range(8, 20)]


# EVENTS
def _parity(words):
    bits = np.zeros_like(words)
    for b in range(15):
        bits ^= (words >> b) & 1
    return words | (bits << 15)


def event_towers(seed, index):
    """Raw tower words (56, 72) of event index: noise, a few Gaussian jets and some electromagnetic towers."""
    rng = np.random.default_rng([seed, index])
    et = rng.integers(0, 4, size=(V11_ROWS, N_PHI), dtype=np.int64)
    n_jets = 3 + index % 6
    for _ in range(n_jets):
        row, phi = int(rng.integers(0, V11_ROWS)), int(rng.integers(0, N_PHI))
        peak = int(rng.integers(40, 700))
        width = float(rng.uniform(0.8, 2.0))
        for dr in range(-5, 6):
            if not 0 <= row + dr < V11_ROWS:
                continue
            for dp in range(-5, 6):
                et[row + dr, (phi + dp) % N_PHI] += int(peak * np.exp(-(dr * dr + dp * dp) / (2 * width ** 2)))
    et = np.minimum(et, 1022)
    had_frac = rng.integers(0, 8, size=et.shape, dtype=np.int64)
    fine_grain = rng.integers(0, 2, size=et.shape, dtype=np.int64)
    words = et | (had_frac << 10) | (fine_grain << 13)
    return _parity(words)


def towers_crc(words):
    return zlib.crc32(np.asarray(words, dtype="<u2").tobytes())


# SETTINGS
def v11_settings(vm):
    """The version 1.1 menu, rows numbered as in version 1.1."""
    s = vm.settings.Settings()
    s.eta_scale = [230 + (7 * r) % 60 for r in range(V11_ROWS)]
    s.zs_threshold = 5
    s.seed_threshold = 12
    s.eg_had_frac_max = 3
    s.eg_seed_threshold = 20
    s.tau_seed_threshold = 30
    s.ht_jet_threshold = 30
    s.ht_eta_min, s.ht_eta_max = 6, 49
    s.ht_threshold[0] = 9000
    s.ht_threshold[1] = 21000
    s.jet_cond[0].et = 200
    s.jet_cond[1].et = 1500
    s.jet_cond[1].eta_min, s.jet_cond[1].eta_max = 10, 45
    s.jet_cond[2].et = 400
    s.jet_cond[2].eta_min, s.jet_cond[2].eta_max = 0, 20
    s.window[0].m2_low = vm.mass.m2_code(900, 900, 8, 8)
    s.window[1].m2_low = vm.mass.m2_code(1500, 1500, 10, 10)
    s.window[1].deta_low, s.window[1].deta_high = 3, 30
    s.window[2].deta_low, s.window[2].deta_high = 0, 8
    s.window[3].deta_low, s.window[3].deta_high = 20, 55
    s.eg_cond[0].et = 150
    s.eg_cond[0].eta_min, s.eg_cond[0].eta_max = 8, 47
    s.tau_cond[0].et = 500
    s.tau_cond[0].eta_min, s.tau_cond[0].eta_max = 0, 30
    terms = [
        dict(use_jet=1, jet_sel=0, jet_min=3),
        dict(use_jet=1, jet_sel=1, jet_min=2),
        dict(use_jet=1, jet_sel=2, jet_min=1),
        dict(use_ht=1, ht_sel=0),
        dict(use_ht=1, ht_sel=1),
        dict(use_mass=1, win_sel=0, win_min=1),
        dict(use_mass=1, win_sel=1, win_min=1),
        dict(use_mass=1, win_sel=2, win_min=3),
        dict(use_mass=1, win_sel=3, win_min=2, use_jet=1, jet_sel=0, jet_min=2),
        dict(use_eg=1, eg_sel=0, eg_min=1),
        dict(use_tau=1, tau_sel=0, tau_min=1),
        dict(use_eg=1, eg_sel=0, eg_min=1, use_mass=1, win_sel=3, win_min=1),
    ]
    for item, fields in zip(s.item, terms):
        for name, value in fields.items():
            setattr(item, name, value)
    # every fired item stays eligible, so each decision depends on its own event only
    s.cost_base = 100
    s.cost_per_tower = 1
    for bucket in s.bucket:
        bucket.credit = 20000
        bucket.depth = 40000
    return s


# VERSION 1.1 MODEL
def load_v11_model(folder):
    """Extract the version 1.1 model from the history and import it as vymodel."""
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", MODEL_COMMIT, "dv/model/vymodel"],
                             check=True, capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", str(folder)], input=archive, check=True)
    for name in [m for m in sys.modules if m == "vymodel" or m.startswith("vymodel.")]:
        del sys.modules[name]
    sys.path.insert(0, str(Path(folder) / "dv" / "model"))
    vm = importlib.import_module("vymodel")
    for sub in ("settings", "towers", "jets", "sort", "backend", "types", "mass", "clusters"):
        importlib.import_module(f"vymodel.{sub}")
    assert vm.settings.N_ROWS == V11_ROWS, "not the version 1.1 model"
    return vm


def candidate_entry(c):
    return None if c is None else [c.row, c.phi, c.et, int(c.sat), int(c.iso)]


def run_v11(vm, settings):
    events = []
    for index in range(N_EVENTS):
        raw = event_towers(SEED, index)
        backend = vm.backend.Backend()
        for bin_, et_bin, mult, offset in LUT_ENTRIES:
            backend.lut.set(bin_, et_bin, mult, offset)
        verdicts = [vm.towers.GOOD] * N_LANES
        none = np.zeros((V11_ROWS, N_PHI), dtype=bool)
        cond = vm.towers.condition_settings(raw, verdicts, none, none, settings)
        found = vm.jets.find_jets(cond.et, cond.sat, settings.seed_threshold)
        front = vm.types.EventFront(bcid=0, event_num=0, quality_flags=cond.quality_flags,
                                    quality_lanes=cond.quality_lanes, zs_count=cond.zs_count,
                                    candidates=found.candidates, cond=cond)
        listed = vm.sort.jet_list(vm.sort.calibrated_jets(found.candidates, settings, backend.lut))
        result = backend.decide(front, listed, settings, 0)
        events.append({
            "index": index,
            "towers_crc32": towers_crc(raw),
            "fired": result.fired,
            "accept": int(result.accept),
            "jets": [[j.valid, j.sat, j.row, j.phi, j.et] for j in result.jets],
            "pair_deta": list(result.masses.deta),
            "pair_code": list(result.masses.code),
            "max_code": result.masses.max_code,
            "win_count": list(result.masses.win_count),
            "ht": result.sums.ht,
            "jet_counts": list(result.counts),
            "eg_list": [candidate_entry(c) for c in result.clusters.eg_list],
            "tau_list": [candidate_entry(c) for c in result.clusters.tau_list],
            "eg_found": result.clusters.eg_found,
            "tau_found": result.clusters.tau_found,
            "zs_count": cond.zs_count,
        })
    return events


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=Path, default=CASE_FILE)
    args = parser.parse_args()
    with tempfile.TemporaryDirectory() as folder:
        vm = load_v11_model(folder)
        settings = v11_settings(vm)
        events = run_v11(vm, settings)
    case = {
        "generated": "Generated file, do not edit. Written by dv/tests/cases/gen_v11_decisions.py from the "
                     f"version 1.1 reference model at commit {MODEL_COMMIT} (dv/model/vymodel).",
        "generator": "dv/tests/cases/gen_v11_decisions.py",
        "model_commit": MODEL_COMMIT,
        "seed": SEED,
        "rows": V11_ROWS,
        "settings": dataclasses.asdict(settings),
        "lut": [list(entry) for entry in LUT_ENTRIES],
        "events": events,
    }
    args.out.write_text(json.dumps(case, indent=1) + "\n")
    fired = [e["fired"] for e in events]
    print(f"{args.out}: {len(events)} events, fired items {[hex(f) for f in fired]}, "
          f"listed jets {[sum(j[0] for j in e['jets']) for e in events]}")


if __name__ == "__main__":
    main()
