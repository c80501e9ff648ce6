#!/usr/bin/env python3
"""Run a suite under Verilator and report line and branch coverage of the RTL.

Every test.cfg of the suite runs all its seeds through run_verilator.sh. Test
directories with the same toplevel and filelist share one Verilator model. A
test.cfg may hold `verilator = no` with a reason in `verilator_reason`; such
directories are listed and not run. The run fails when a build or a test
fails, or when no coverage data appears.

Coverage is counted in Verilator's coverage points: a line point stands for
a block of statements, a branch point for one arm of an if or case. Points
are counted once per source position, so a point is covered when any test
reaches it in any instance of its module, whatever the parameters.
"""
import argparse
import collections
import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_suite import ROOT, cfg_dir, jobs_for  # noqa: E402

RUNNER = ROOT / "dv" / "sim" / "run_verilator.sh"
KEY_FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
KINDS = ("line", "branch")


def run_job(name, seed, cfg, build, model):
    env = dict(os.environ, SEED=seed)
    env["PYTHONPATH"] = str(cfg_dir(name)) + (":" + env["PYTHONPATH"] if env.get("PYTHONPATH") else "")
    if model:
        env["VERILATOR_MODEL"] = str(model)
    args = cfg.get("args", "").split()
    start = time.time()
    proc = subprocess.run(
        [str(RUNNER), str(build), cfg["toplevel"], cfg["module"], cfg["filelist"], *args],
        cwd=ROOT, env=env, capture_output=True, text=True)
    return name, seed, proc.returncode, proc.stdout + proc.stderr, time.time() - start


def read_points(path):
    """Yield (file, key, kind, count) for every point of a coverage file."""
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = dict(KEY_FIELD.findall(body))
        kind = fields.get("t")
        if kind not in KINDS:
            continue
        source = Path(os.path.normpath(fields.get("f", "")))
        key = (source, fields.get("l"), fields.get("n"), kind, fields.get("o"))
        yield source, key, kind, int(count)


def report(dat_files):
    hits = {}
    for dat in dat_files:
        for source, key, kind, count in read_points(dat):
            hits[key] = hits.get(key, 0) + count
    per_file = collections.defaultdict(lambda: {k: [0, 0] for k in KINDS})
    rtl = (ROOT / "rtl").resolve()
    for key, count in hits.items():
        source, kind = key[0], key[3]
        try:
            rel = source.resolve().relative_to(rtl)
        except ValueError:
            continue
        per_file[f"rtl/{rel}"][kind][1] += 1
        if count > 0:
            per_file[f"rtl/{rel}"][kind][0] += 1
    if not per_file:
        return None

    def pct(pair):
        return f"{100.0 * pair[0] / pair[1]:5.1f}% ({pair[0]}/{pair[1]})" if pair[1] else "   -"

    total = {k: [0, 0] for k in KINDS}
    print(f"{'file':48s}  {'lines':>20s}  {'branches':>20s}")
    for name in sorted(per_file):
        entry = per_file[name]
        for kind in KINDS:
            total[kind][0] += entry[kind][0]
            total[kind][1] += entry[kind][1]
        print(f"{name:48s}  {pct(entry['line']):>20s}  {pct(entry['branch']):>20s}")
    print(f"{'total':48s}  {pct(total['line']):>20s}  {pct(total['branch']):>20s}")
    return total


def meets_minimum(total, args):
    """Print the totals against the minimums and tell whether both hold."""
    ok = True
    for kind, minimum in (("line", args.min_line), ("branch", args.min_branch)):
        covered, points = total[kind]
        value = 100.0 * covered / points if points else 0.0
        verdict = "ok" if value >= minimum else "FAIL"
        print(f"{verdict}: {kind} coverage {value:.1f}% ({covered}/{points}), minimum {minimum:.1f}%")
        ok = ok and value >= minimum
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", default="ci")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--min-line", type=float, default=90.0,
                        help="lowest total line coverage that passes, in percent")
    parser.add_argument("--min-branch", type=float, default=90.0,
                        help="lowest total branch coverage that passes, in percent")
    parser.add_argument("--report-only", action="store_true",
                        help="report the coverage files of an earlier run in --build")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    if args.report_only:
        dat_files = sorted(Path(args.build).resolve().glob("*/seed*/coverage.dat"))
        total = report(dat_files) if dat_files else None
        if total is None:
            print(f"FAIL: no coverage data of any RTL file in {args.build}")
            return 1
        return 0 if meets_minimum(total, args) else 1

    jobs = jobs_for(args.suite, args.only)
    if not jobs:
        print(f"FAIL: no test directory in suite '{args.suite}'")
        return 1

    # Group by model; list the directories that do not run here.
    groups = collections.OrderedDict()
    skipped = []
    for name, seed, cfg in jobs:
        if cfg.get("verilator", "yes").lower() == "no":
            skipped.append((name, cfg.get("verilator_reason", "no reason given")))
            continue
        groups.setdefault((cfg["toplevel"], cfg["filelist"]), []).append((name, seed, cfg))

    build_root = Path(args.build).resolve()
    failures = 0
    dat_files = []
    os.environ.setdefault("VERILATOR_JOBS", str(max(1, args.jobs)))
    for (toplevel, _), members in groups.items():
        first, rest = members[0], members[1:]
        results = []

        # The first run builds the model, the others reuse it.
        name, seed, cfg = first
        build = build_root / name.replace("/", "_") / f"seed{seed}"
        results.append(run_job(name, seed, cfg, build, None))
        model_dir = build / "obj"
        if results[0][2] == 0 or (model_dir / "Vtop").exists():
            with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
                futures = [
                    pool.submit(run_job, n, s, c,
                                build_root / n.replace("/", "_") / f"seed{s}", model_dir)
                    for n, s, c in rest
                ]
                results += [f.result() for f in futures]
        else:
            for n, s, _ in rest:
                results.append((n, s, 1, f"FAIL: model of {toplevel} did not build", 0.0))

        for name, seed, rc, out, secs in results:
            status = "ok" if rc == 0 else "FAILED"
            print(f"== {name} seed {seed}: {status} ({secs:.0f} s)")
            for line in out.splitlines():
                if line.startswith(("PASS", "FAIL", "KNOWN-FAIL")):
                    print(f"   {line}")
            if rc != 0:
                failures += 1
            dat = build_root / name.replace("/", "_") / f"seed{seed}" / "coverage.dat"
            if dat.is_file() and dat.stat().st_size > 0:
                dat_files.append(dat)

    for name, reason in skipped:
        print(f"== {name}: not run under Verilator ({reason})")

    if dat_files:
        merged = build_root / "merged.dat"
        proc = subprocess.run(["verilator_coverage", "-write", str(merged), *map(str, dat_files)],
                              capture_output=True, text=True)
        if proc.returncode != 0:
            print(proc.stdout + proc.stderr)
            print("FAIL: verilator_coverage could not merge the coverage files")
            failures += 1
    total = report(dat_files) if dat_files else None
    if total is None:
        print("FAIL: no coverage data of any RTL file")
        return 1
    runs = sum(len(m) for m in groups.values())
    print(f"suite {args.suite}: {runs - failures} of {runs} runs clean, "
          f"{len(skipped)} test directories not run under Verilator")
    if not meets_minimum(total, args):
        failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
