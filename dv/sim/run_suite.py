#!/usr/bin/env python3
"""Run every cocotb test directory of a suite in parallel and summarize.

Each test directory under dv/tests holds a test.cfg of key=value lines:
toplevel, filelist (from the repository root), module, suites (comma list,
for example ci,long) and optional seeds (comma list), args and timeout (wall
seconds of one run, 1,800 unless given).
"""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
DEFAULT_TIMEOUT = 1800
KEYS = {"toplevel", "filelist", "module", "suites", "seeds", "args", "timeout",
        "verilator", "verilator_reason"}


def read_cfg(path):
    cfg = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        key, equals, value = line.partition("=")
        if not equals or key.strip() not in KEYS:
            raise SystemExit(f"{path}:{number}: not a known key: {line}")
        cfg[key.strip()] = value.strip()
    for key in ("toplevel", "filelist", "module", "suites"):
        if key not in cfg:
            raise SystemExit(f"{path}: missing '{key}'")
    return cfg


def jobs_for(suite, only):
    jobs = []
    for cfg_path in sorted((ROOT / "dv" / "tests").rglob("test.cfg")):
        cfg = read_cfg(cfg_path)
        name = cfg_path.parent.relative_to(ROOT / "dv" / "tests").as_posix()
        if suite not in [s.strip() for s in cfg["suites"].split(",")]:
            continue
        if only and not any(o in name for o in only):
            continue
        for seed in cfg.get("seeds", "1").split(","):
            jobs.append((name, seed.strip(), cfg))
    return jobs


def job_env(name, seed, cfg):
    """Environment of one seed run of a test directory, for either runner."""
    env = dict(os.environ, SEED=seed)
    env.pop("TESTCASE", None)  # a suite always runs whole modules
    if "timeout" in cfg:
        env["SIM_TIMEOUT"] = cfg["timeout"]
    env["PYTHONPATH"] = str(cfg_dir(name)) + (":" + env["PYTHONPATH"] if env.get("PYTHONPATH") else "")
    return env


def run_job(name, seed, cfg, build_root):
    build = build_root / name.replace("/", "_") / f"seed{seed}"
    env = job_env(name, seed, cfg)
    args = cfg.get("args", "").split()
    start = time.time()
    proc = subprocess.run(
        [str(ROOT / "tools" / "run_cocotb.sh"), str(build), cfg["toplevel"], cfg["module"], cfg["filelist"], *args],
        cwd=ROOT, env=env, capture_output=True, text=True)
    return name, seed, proc.returncode, proc.stdout + proc.stderr, time.time() - start


def cfg_dir(name):
    return ROOT / "dv" / "tests" / name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", default="ci")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=str(ROOT / "build" / "sim"))
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    jobs = jobs_for(args.suite, args.only)
    if not jobs:
        print(f"FAIL: no test directory in suite '{args.suite}'")
        return 1
    # Runs given a longer time-out are the longer ones, so they start first
    # and the pool does not end on one of them alone.
    jobs.sort(key=lambda job: -int(job[2].get("timeout", DEFAULT_TIMEOUT)))
    build_root = Path(args.build)
    failures = 0
    total_pass = total_fail = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_job, n, s, c, build_root) for n, s, c in jobs]
        for fut in concurrent.futures.as_completed(futures):
            name, seed, rc, out, secs = fut.result()
            status = "ok" if rc == 0 else "FAILED"
            print(f"== {name} seed {seed}: {status} ({secs:.0f} s)")
            for line in out.splitlines():
                if line.startswith(("PASS", "FAIL", "KNOWN-FAIL")):
                    print(f"   {line}")
                    if line.startswith("PASS "):
                        total_pass += 1
                    elif line.startswith(("FAIL ", "KNOWN-FAIL ")):
                        total_fail += 1
            if rc != 0:
                failures += 1
    print(f"suite {args.suite}: {len(jobs) - failures} of {len(jobs)} runs clean")
    print(f"{total_pass} passed, {total_fail} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
