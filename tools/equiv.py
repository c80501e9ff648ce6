#!/usr/bin/env python3
"""Prove routed (or synthesized) unit netlists equal to the RTL with eqcheck.

usage: equiv.py --netlists DIR --build DIR [--budget UNIT=SECONDS ..] UNIT..

For each unit the netlist is DIR/UNIT/final/UNIT.v, finished when DIR/UNIT/DONE
exists; the synthesis stages of the same run, where found beside it, guide the
search. A missing netlist, a refused input, a difference, no answer, a
time-out or a crash fails the unit. Only eqcheck's exit 0 with its
EQUIVALENT verdict passes.
"""
import argparse
import concurrent.futures
import hashlib
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
LIB_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "lib" / "NLDM"
LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "fakeram7_64x256.lib",
    "fakeram7_256x256.lib",
]
CLOCKS = ["clk_i"]
RESETS = {"rst_ni": 0}
RESET_CYCLES = 2

# Physical cells of the layout, without logic
PHYSICAL_CELLS = ["TAPCELL_ASAP7_75t_R", "FILLERxp5_ASAP7_75t_R", "FILLER_ASAP7_75t_R", "DECAPx1_ASAP7_75t_R",
                  "DECAPx2_ASAP7_75t_R", "DECAPx4_ASAP7_75t_R", "DECAPx6_ASAP7_75t_R", "DECAPx10_ASAP7_75t_R"]

DEFAULT_BUDGET_S = 900
# Large units get a longer wall budget
BUDGETS_S = {
    "vy_jet_finder": 5400,
    "vy_pair_mass": 5400,
    "vy_jet_sort": 3600,
    "vy_tower_cond": 3600,
    "vy_aligner": 3600,
    "vy_jet_out": 1800,
    "vy_ctrl": 1800,
}
# An x of the RTL (an index past the end, say) may take any value in the
# netlist; these findings are listed with the result. The others fail.
DONT_CARE_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}
REFUSED_FINDINGS = {"z", "latch", "stop"}
THREADS = int(os.environ.get("EQUIV_THREADS", "2"))


def sha(path):
    return hashlib.sha256(path.read_bytes()).hexdigest()[:12]


def libs():
    paths = [LIB_DIR / name for name in LIBS]
    missing = [str(p) for p in paths if not p.is_file()]
    if missing:
        raise SystemExit(f"FAIL: missing Liberty files {missing}")
    return paths


def find_stages(unit_dir):
    for candidate in (unit_dir / "stages", unit_dir / "final" / "stages", unit_dir / "synth" / "stages"):
        if candidate.is_dir() and any(candidate.iterdir()):
            return candidate
    return None


def rtl_drift(listing, modules):
    """The unit's RTL files (one module a file, and the packages) changed since
    the netlist was synthesized, from the checksums kept beside it."""
    if not listing.is_file():
        return "not recorded beside the netlist"
    changed = []
    for line in listing.read_text().splitlines():
        parts = line.split()
        if len(parts) != 2:
            continue
        digest, name = parts
        stem = Path(name).name.split(".")[0]
        if stem not in modules and not stem.endswith("_pkg") and not name.endswith(".svh"):
            continue
        path = ROOT / name
        if not path.is_file() or hashlib.sha256(path.read_bytes()).hexdigest() != digest:
            changed.append(name)
    return f"changed since synthesis: {' '.join(changed)}" if changed else "as synthesized"


def count_cells(netlist):
    cells = 0
    for line in netlist.read_text(errors="replace").splitlines():
        words = line.split()
        if len(words) >= 2 and words[0].endswith("_ASAP7_75t_R") and not words[0].startswith(
                tuple(PHYSICAL_CELLS)):
            cells += 1
        elif len(words) >= 2 and words[0].startswith("fakeram7_"):
            cells += 1
    return cells


def physical_cells_in(netlist):
    text = netlist.read_text(errors="replace")
    return [cell for cell in PHYSICAL_CELLS if f"{cell} " in text]


def write_job(path, unit, budget, dont_care, physical):
    lib_list = ", ".join(f"'{p}'" for p in libs())
    clocks = ", ".join(f"'{c}'" for c in CLOCKS)
    ignored = ", ".join(f"'{c}'" for c in physical)
    resets = ", ".join(f"{name}: {level}" for name, level in RESETS.items())
    path.write_text(
        "input_paths:\n"
        "  - ['in/ref.v', 'in/ref.v.boxes']\n"
        "  - ['in/net.v', 'in/ref.v.boxes']\n"
        f"verilog_design1_top: '{unit}'\n"
        f"verilog_design2_top: '{unit}'\n"
        f"liberty_files: [{lib_list}]\n"
        + (f"ignored_cells: [{ignored}]\n" if physical else "")
        + "mode: replace\n"
        f"golden_x: {'dont_care' if dont_care else 'free'}\n"
        "coarse_cells: true\n"
        f"clock: [{clocks}]\n"
        f"reset: {{{resets}}}\n"
        f"reset_cycles: {RESET_CYCLES}\n"
        + ("hints: ['in/st']\n" if (path.parent / "in" / "st").is_dir() else "")
        + f"budget_wall_s: {budget}\n"
        f"threads: {THREADS}\n"
        "report_json: report.json\n"
        "log_file: eqcheck.log\n")


def reference(unit, work):
    """The RTL of the unit as eqcheck's golden, macros as boxes."""
    cmd = ["gatesyn", "ref", "--top", unit]
    for lib in libs():
        cmd += ["--lib", str(lib)]
    cmd += ["-I", str(ROOT / "rtl" / "common"), "-D", "VY_ASAP7_MACROS=1", "-F", str(ROOT / "rtl" / "vy_l1t.f"),
            "-o", "in/ref.v", "--findings", "in/findings.txt"]
    with open(work / "ref.log", "w") as log:
        rc = subprocess.run(cmd, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
    if rc != 0:
        return f"reference refused (exit {rc}, see ref.log)", []
    findings = [line for line in (work / "in" / "findings.txt").read_text().splitlines() if line.strip()]
    refused = [line for line in findings if line.split()[0] in REFUSED_FINDINGS]
    if refused:
        return f"reference findings: {'; '.join(refused[:4])}", []
    return None, [line for line in findings if line.split()[0] in DONT_CARE_FINDINGS]


def prove(unit, netlists, build, budget):
    try:
        return prove_unit(unit, netlists, build, budget)
    except Exception as error:  # a crash of the flow fails the unit, not the others
        return {"unit": unit, "result": "FAIL", "detail": f"crash: {error!r}", "seconds": 0.0, "budget": budget,
                "cells": 0}


def prove_unit(unit, netlists, build, budget):
    unit_dir = netlists / unit
    netlist = unit_dir / "final" / f"{unit}.v"
    row = {"unit": unit, "source": str(netlist), "result": "FAIL", "detail": "", "seconds": 0.0,
           "budget": budget, "cells": 0}
    if not netlist.is_file() or not (unit_dir / "DONE").is_file():
        row["detail"] = "no finished netlist (final netlist or DONE missing)"
        return row
    row["cells"] = count_cells(netlist)
    row["sha"] = sha(netlist)

    # eqcheck refuses links and inputs in its own folder, so copy them one level down
    work = (build / unit).resolve()
    if work.exists():
        shutil.rmtree(work)
    (work / "in").mkdir(parents=True)
    shutil.copyfile(netlist, work / "in" / "net.v")
    stages = find_stages(unit_dir)
    if stages is not None:
        shutil.copytree(stages, work / "in" / "st")
    row["hints"] = "yes" if stages is not None else "no"

    problem, dont_care = reference(unit, work)
    if problem:
        row["detail"] = problem
        return row
    row["dont_care"] = dont_care
    modules = {line.split()[1] for line in (work / "in" / "findings.txt").read_text().splitlines()
               if line.startswith("module ")}
    row["rtl"] = rtl_drift(unit_dir / "final" / "rtl_sha256.txt", modules)
    write_job(work / "job.yaml", unit, budget, bool(dont_care), physical_cells_in(work / "in" / "net.v"))

    start = time.time()
    with open(work / "run.out", "w") as out:
        try:
            rc = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=work, stdout=out,
                                stderr=subprocess.STDOUT, timeout=budget + 600).returncode
        except subprocess.TimeoutExpired:
            rc = None
    row["seconds"] = time.time() - start
    text = (work / "run.out").read_text(errors="replace")
    verdict = next((line.split("Verdict:", 1)[1].strip() for line in text.splitlines() if "Verdict:" in line), "")
    row["verdict"] = verdict
    if rc is None:
        row["detail"] = f"killed after {budget + 600} s"
    elif rc == 0 and verdict.startswith("EQUIVALENT"):
        row["result"] = "PASS"
        row["detail"] = "equivalent (exit 0)"
    else:
        names = {1: "not equivalent", 2: "no answer", 3: "netlist refused", 4: "job, library or golden refused",
                 5: "could not run"}
        row["detail"] = f"exit {rc}: {names.get(rc, 'crash')}" + (f"; {verdict[:120]}" if verdict else "")
    return row


def report(row):
    print(f"{row['result']} {row['unit']}: {row['detail']} ({row['seconds']:.0f} s of {row['budget']} s, "
          f"{row['cells']} cells)", flush=True)
    if "rtl" in row:
        print(f"   RTL {row['rtl']}", flush=True)
    for finding in row.get("dont_care", []):
        print(f"   don't care: {finding}", flush=True)


def write_summary(path, rows, units, rtl_text, netlists):
    """Rewritten after every unit, so that a long proof still leaves the others on record."""
    lines = [f"# {rtl_text}, netlists from {netlists}",
             "# unit cells sha256 hints result seconds budget detail"]
    done = {row["unit"]: row for row in rows}
    for unit in units:
        row = done.get(unit)
        if row is None:
            lines.append(f"{unit} - - - PENDING - - not finished yet")
            continue
        lines.append(f"{unit} {row['cells']} {row.get('sha', '-')} {row.get('hints', '-')} {row['result']} "
                     f"{row['seconds']:.0f} {row['budget']} {row['detail']}")
        if "rtl" in row:
            lines.append(f"#   {unit} RTL {row['rtl']}")
        for finding in row.get("dont_care", []):
            lines.append(f"#   {unit} x of the RTL taken as don't care: {finding}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlists", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--budget", action="append", default=[], help="UNIT=SECONDS")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    budgets = dict(BUDGETS_S)
    for item in args.budget:
        unit, seconds = item.split("=", 1)
        budgets[unit] = int(seconds)
    netlists = Path(args.netlists).resolve()
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    rtl = subprocess.run(["git", "-C", str(ROOT), "log", "-1", "--format=%h"], capture_output=True,
                         text=True).stdout.strip()
    dirty = subprocess.run(["git", "-C", str(ROOT), "status", "--short", "rtl"], capture_output=True,
                           text=True).stdout.strip()
    rtl_text = f"RTL {rtl}" + (" with uncommitted changes in rtl/" if dirty else "") + time.strftime(
        " as read at %H:%M UTC", time.gmtime())

    # Smallest netlists first, so that a long proof holds up no short one
    def size(unit):
        netlist = netlists / unit / "final" / f"{unit}.v"
        return netlist.stat().st_size if netlist.is_file() else 0

    order = sorted(args.units, key=size)
    rows = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, unit, netlists, build, budgets.get(unit, DEFAULT_BUDGET_S)) for unit in order]
        for future in concurrent.futures.as_completed(futures):
            row = future.result()
            rows.append(row)
            report(row)
            write_summary(build / "summary.txt", rows, args.units, rtl_text, netlists)
    passed = sum(row["result"] == "PASS" for row in rows)
    print(f"equivalence: {passed} of {len(rows)} units proved ({rtl_text})")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
