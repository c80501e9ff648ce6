#!/usr/bin/env python3
"""Run every cocotb test directory of a suite in parallel and summarize.

Each test directory under dv/tests holds a test.cfg of key=value lines:
toplevel, filelist (from the repository root), module, suites (comma list,
for example ci,long) and optional seeds (comma list), args and timeout (wall
seconds of one run, 1,800 unless given).

Every clean run leaves passed.txt in its folder with a digest of the tree it
ran on, written once the suite has ended on an unchanged tree, so that the
mutant runner can take it as the baseline of that run.
"""
import argparse
import hashlib
import os
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from check_results import ASSERT_PATTERN, INIT_PATTERN, failure_seen, load_known  # noqa: E402
from slots import JobPool, Task, descendants, schedule  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
# Folders that a run reads, and that a mutant copy of the tree holds
TREE_DIRS = ("rtl", "dv", "tools", "scripts")
PASSED = "passed.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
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
    env["PYTHONPATH"] = ":".join(filter(None, [str(ROOT / "dv" / "tests" / name), env.get("PYTHONPATH")]))
    return env


def tree_digest(root=ROOT):
    """SHA-256 of the name and content of every file in the folders a run
    reads, caches aside."""
    digest = hashlib.sha256()
    for folder in TREE_DIRS:
        for path in sorted((root / folder).rglob("*")):
            if "__pycache__" in path.parts or path.suffix == ".pyc" or not path.is_file():
                continue
            data = path.read_bytes()
            digest.update(f"{path.relative_to(root).as_posix()}\0{len(data)}\0".encode())
            digest.update(data)
    return digest.hexdigest()


def run_dir(build_root, name, seed):
    return Path(build_root) / name.replace("/", "_") / f"seed{seed}"


def read_passed(folder):
    """(tree digest, wall seconds) of a clean run in folder, or None."""
    path = Path(folder) / PASSED
    if not path.is_file():
        return None
    fields = dict(line.split(" ", 1) for line in path.read_text().splitlines() if " " in line)
    try:
        return fields["tree"].strip(), float(fields["seconds"])
    except (KeyError, ValueError):
        return None


def signal_tree(root, number, leaves_only=False):
    """Send a signal to every process below root and to root, or only to
    the processes below root that have no children (the simulator), so that
    every parent goes on to reap its child."""
    targets = [pid for pid, parent in descendants(root) if not (leaves_only and parent)]
    for pid in targets + ([] if leaves_only else [root]):
        try:
            os.kill(pid, number)
        except OSError:
            pass


class LogWatch:
    """Reads the lines added to a log since the last look, and tells whether
    any shows a failed assertion or initial check."""

    def __init__(self, path):
        self.path = Path(path)
        self.offset = 0

    def failed(self):
        try:
            with open(self.path, "rb") as handle:
                handle.seek(self.offset)
                data = handle.read()
        except OSError:
            return False
        end = data.rfind(b"\n") + 1
        self.offset += end
        text = data[:end].decode(errors="replace")
        return bool(ASSERT_PATTERN.search(text) or INIT_PATTERN.search(text))


def run_measured(command, watch=None, timeout=None, **kwargs):
    """Run a command to its end; return (exit code, output, CPU seconds of it
    and every process it waited for, whether it was stopped).

    With watch, the path of the simulator log, the command is stopped at the
    first failed assertion that the log shows. SIGTERM goes to the simulator
    alone, so that the run ends as after a simulator error and its CPU time
    is counted, and past 30 s every process of the run is killed. Past the
    timeout in seconds, every process of the run is killed and
    subprocess.TimeoutExpired is raised."""
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            **kwargs)
    output = []
    reader = threading.Thread(target=lambda: output.append(proc.stdout.read()), daemon=True)
    reader.start()
    log = LogWatch(watch) if watch else None
    deadline = None if timeout is None else time.time() + timeout
    stopped_at = None
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG if log or deadline else 0)
        if pid:
            break
        if deadline is not None and time.time() > deadline:
            signal_tree(proc.pid, signal.SIGKILL)
            os.wait4(proc.pid, 0)
            reader.join()
            proc.stdout.close()
            raise subprocess.TimeoutExpired(command, timeout)
        if log is not None and stopped_at is None and log.failed():
            stopped_at = time.time()
            signal_tree(proc.pid, signal.SIGTERM, leaves_only=True)
        elif stopped_at is not None and time.time() > stopped_at + 30:
            signal_tree(proc.pid, signal.SIGKILL)
        time.sleep(0.5)
    proc.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    proc.stdout.close()
    return proc.returncode, "".join(output), usage.ru_utime + usage.ru_stime, stopped_at is not None


def run_job(name, seed, cfg, build_root, first_failure=False):
    build = run_dir(build_root, name, seed)
    (build / PASSED).unlink(missing_ok=True)
    env = job_env(name, seed, cfg)
    if first_failure:
        # The tests after a failure are recorded as failed without running.
        # A module with a listed known failure runs whole, because its known
        # failure would end the run and count as a failure of the mutant.
        modules = {m.strip() for m in cfg["module"].split(",")}
        known = {entry.rsplit(".", 1)[0] for entry in load_known(KNOWN_FAILURES)}
        if not modules & known:
            env["COCOTB_MAX_FAILURES"] = "1"
        (build / "sim.log").unlink(missing_ok=True)
    args = cfg.get("args", "").split()
    rc, out, cpu, stopped = run_measured(
        [str(ROOT / "tools" / "run_cocotb.sh"), str(build), cfg["toplevel"], cfg["module"], cfg["filelist"], *args],
        watch=build / "sim.log" if first_failure else None, cwd=ROOT, env=env)
    if stopped:
        out += "FAIL: stopped at the first failed assertion in sim.log\n"
    return (rc, out), cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--suite", default="ci")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=str(ROOT / "build" / "sim"))
    parser.add_argument("--first-failure", action="store_true",
                        help="end each run at its first failed test and start no run after a "
                             "run that failed a test or an assertion (for mutants)")
    parser.add_argument("--pool", help="folder of job slots shared with other runners")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    jobs = jobs_for(args.suite, args.only)
    if not jobs:
        print(f"FAIL: no test directory in suite '{args.suite}'")
        return 1
    build_root = Path(args.build)
    tree = tree_digest()
    failures = 0
    total_pass = total_fail = 0
    total_cpu = 0.0
    clean = []

    def ended(task, name, seed):
        nonlocal failures, total_pass, total_fail, total_cpu
        rc, out = task.result
        total_cpu += task.cpu
        # A run that exits cleanly but reports no test is a failure too.
        ran = [line for line in out.splitlines() if line.startswith(("PASS ", "KNOWN-FAIL "))]
        if rc == 0 and not ran:
            rc = 1
            out += "FAIL: the run reported no test\n"
        status = "ok" if rc == 0 else "FAILED"
        print(f"== {name} seed {seed}: {status} ({task.seconds:.0f} s, {task.cpu:.0f} s of CPU)",
              flush=True)
        for line in out.splitlines():
            if line.startswith(("PASS", "FAIL", "KNOWN-FAIL")):
                print(f"   {line}")
                if line.startswith("PASS "):
                    total_pass += 1
                elif line.startswith(("FAIL ", "KNOWN-FAIL ")):
                    total_fail += 1
        if rc != 0:
            failures += 1
            if args.first_failure and failure_seen(run_dir(build_root, name, seed)):
                return None
        else:
            clean.append((name, seed, task.seconds, task.cpu))
        return []

    # Runs given a longer time-out are the longer ones, so they start first
    # and the pool does not end on one of them alone.
    tasks = []
    for index, (name, seed, cfg) in enumerate(jobs):
        task = Task(lambda name=name, seed=seed, cfg=cfg: run_job(name, seed, cfg, build_root,
                                                                  args.first_failure),
                    (-int(cfg.get("timeout", DEFAULT_TIMEOUT)), index),
                    then=lambda done, name=name, seed=seed: ended(done, name, seed),
                    failed=(1, "FAIL: the run ended in an error\n"))
        task.key = (name, seed)
        tasks.append(task)
    left = schedule(tasks, max(1, args.jobs), JobPool(args.pool))
    reason = "a run before it failed" if failures else "it never started"
    for task in left:
        print(f"== {task.key[0]} seed {task.key[1]}: not run, {reason}")
        failures += 1

    # A run is marked clean only when the tree did not change under the suite.
    if tree_digest() == tree:
        for name, seed, secs, cpu in clean:
            (run_dir(build_root, name, seed) / PASSED).write_text(
                f"tree {tree}\nseconds {secs:.1f}\ncpu {cpu:.1f}\n")
    else:
        print("the tree changed during the suite, so no run is marked clean")
    print(f"suite {args.suite}: {len(jobs) - failures} of {len(jobs)} runs clean, "
          f"{total_cpu:.0f} s of CPU")
    print(f"{total_pass} passed, {total_fail} failed")
    if total_pass + total_fail == 0:
        print("FAIL: no test ran")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
