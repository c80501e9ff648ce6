#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

These are deliberate test bugs, applied only to copies under the build folder.
A mutant is killed when its test fails (a failed check, an assertion or the
testbench's cycle watchdog). A build error, a wall-clock time-out or a run
that fails with every test passed and no assertion message is not a kill. A
mutant listed in equivalence.csv is proved equivalent with eqy on the
synthesis view of its unit, or by a SymbiYosys proof that the line it
changes never decides, and runs its test only when the proof does not hold.
At most two survivors may be waived.

A mutant run ends at its first failed test or assertion, because one
failure kills the mutant: each seed ends its tests there, and later seeds
do not start. Every test still runs in the baselines.

Baselines and mutants share one pool of --jobs workers. Each mutant starts
once the baseline of its own test has passed. The pool always starts the
waiting run with the longest path to the end of the run: a baseline counts
twice its own time and the test time-out on top when one of its mutants is
listed for a proof, a mutant its baseline's time, and a mutant listed for a
proof the time-out on top. Times come from an earlier suite run given by
--times. So the baselines of the unit tests with proof rows start first,
and the mutants of a test start as soon as its baseline has passed, beside
baselines still running. A failed baseline stops every run not yet started.

With --baselines, a test whose every run passed in that suite build folder
on a tree identical to this one takes that result as its baseline and is not
run again.
"""
import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "sim"))
from check_results import ASSERT_PATTERN, INIT_PATTERN  # noqa: E402
from run_suite import TREE_DIRS as COPY_DIRS  # noqa: E402
from run_suite import jobs_for, read_passed, run_dir, signal_tree, tree_digest  # noqa: E402
from slots import JobPool  # noqa: E402


def prepare(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPY_DIRS:
        shutil.copytree(ROOT / name, work / name, ignore=shutil.ignore_patterns("__pycache__"))
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved with later edits; take it where it is now
        # when its text is still unique in the file.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def prove(row, work, spec, jobs, timeout):
    """Prove a mutant equivalent to the design with eqy, or, for a
    row whose top is 'sby', by the named SymbiYosys proof that the line it
    changes never decides. A proof past the time-out proves nothing."""
    if spec["top"] == "sby":
        config = ROOT / spec["files"]
        finished = run_limited(["sby", "-f", "--prefix", str(work / "proof"), config.name],
                               config.parent, timeout)
        (work / "equivalence.log").write_text(finished[1] if finished else "time-out\n")
        return ("proved-equivalent" if finished and finished[0] == 0 else "survived",
                finished[2] if finished else 0.0)
    if row["file"] not in spec["files"].split():
        # Without the changed file both sides would be the design itself.
        return f"error: {row['file']} is not among the files of its proof", 0.0
    if spec.get("partition") not in ("net", "bit"):
        return f"error: partition of row {row['id']} is neither net nor bit", 0.0
    files_gold = " ".join(str(ROOT / f) for f in spec["files"].split())
    files_gate = " ".join(str(work / f) for f in spec["files"].split())
    include = ROOT / "rtl" / "common"
    # Nets named in the unmatched column are not paired, so the wide adder
    # trees they belong to fall into a few larger partitions instead of
    # thousands of one-net ones. A row whose partition column is "net" puts
    # every bit of a paired net into one partition with the other bits of
    # that net, since one proof per bit spends most of its time starting the
    # solver. A row left at "bit" needs the bits apart to close its
    # induction.
    unmatched = "".join(f"gold-nomatch {pattern}\n"
                        for pattern in (spec.get("unmatched") or "").split())
    config = work / "equivalence.eqy"
    config.write_text(
        "[gold]\n"
        f"read_slang -D SYNTHESIS -I {include} {files_gold} --top {spec['top']}\n"
        f"prep -top {spec['top']}\n\n"
        "[gate]\n"
        f"read_slang -D SYNTHESIS -I {include} {files_gate} --top {spec['top']}\n"
        f"prep -top {spec['top']}\n\n"
        + (f"[match *]\n{unmatched}\n" if unmatched else "")
        + ("[partition *]\nmerge * \\1\n\n" if spec.get("partition") == "net" else "")
        + "[strategy simple]\nuse sat\n")
    finished = run_limited(["eqy", "-f", "-j", str(jobs), str(config)], work, timeout)
    (work / "equivalence.log").write_text(finished[1] if finished else "time-out\n")
    return ("proved-equivalent" if finished and finished[0] == 0 else "survived",
            finished[2] if finished else 0.0)


def run_limited(command, cwd, timeout):
    """Run a command in a session of its own. Past the time-out the command
    and every process below it are killed, simulator and solvers included,
    and None is returned instead of (exit code, output, CPU seconds)."""
    proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    output = []
    reader = threading.Thread(target=lambda: output.append(proc.stdout.read()), daemon=True)
    reader.start()
    # wait4 gives the CPU time of the command and all it waited for, which
    # the waits of subprocess do not keep.
    deadline = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            break
        if time.time() > deadline:
            signal_tree(proc.pid, signal.SIGKILL)
            os.wait4(proc.pid, 0)
            proc.returncode = -signal.SIGKILL
            reader.join()
            return None
        time.sleep(0.2)
    proc.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    proc.stdout.close()
    return proc.returncode, "".join(output), usage.ru_utime + usage.ru_stime


def classify(work, test, timeout, first_failure=False):
    """Outcome of the test on the tree in work, and its CPU seconds."""
    build = work / "build" / "sim"
    finished = run_limited(["python3", "dv/sim/run_suite.py", "--suite", "ci", "--jobs", "1",
                            "--build", str(build), *(["--first-failure"] if first_failure else []),
                            test], work, timeout)
    if finished is None:
        return "timeout", 0.0
    return verdict(build, finished[0]), finished[2]


def verdict(build, code):
    if code == 0:
        return "survived"
    failed = False
    found = False
    for results in build.rglob("results.xml"):
        found = True
        for case in ET.parse(results).getroot().iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                failed = True
    logs = "".join(p.read_text(errors="replace") for p in build.rglob("sim.log"))
    if failed or ASSERT_PATTERN.search(logs) or INIT_PATTERN.search(logs):
        return "killed"
    if not found:
        return "no-build"
    # A run that failed with every test passed and no assertion message (a
    # simulator error exit, say) is no kill.
    return "no-verdict"


def earlier_times(folder):
    """Seconds of each test directory in an earlier suite run, from its
    results files."""
    times = {}
    if not folder or not Path(folder).is_dir():
        return times
    for results in Path(folder).glob("*/seed*/results.xml"):
        try:
            root = ET.parse(results).getroot()
        except ET.ParseError:
            continue
        seconds = sum(float(suite.get("time", 0)) for suite in root.iter("testsuite"))
        name = results.parent.parent.name
        times[name] = times.get(name, 0.0) + seconds
    return times


def run_pool(jobs, baselines, after_baseline, ready=(), pool=None):
    """Run the baseline tasks and whatever each passing one releases, the
    longest first, on at most jobs workers at a time and no more than the
    shared job pool gives.

    baselines holds (estimate, key, work); work returns (outcome, CPU
    seconds). after_baseline(key, outcome, secs) returns the (estimate, key,
    work) tasks released by a finished baseline, or None to stop everything
    not yet started. ready holds tasks released from the start. Every
    outcome, its seconds and its CPU seconds are returned by key.
    """
    lock = threading.Condition()
    queue = [(estimate, 0, key, work) for estimate, key, work in baselines]
    queue += [(estimate, 1, key, work) for estimate, key, work in ready]
    results = {}
    elapsed = {}
    cpu = {}
    running = 0
    stopped = False
    pool = pool or JobPool()

    def worker(stage, key, work, token):
        nonlocal running, stopped
        start = time.time()
        try:
            outcome, seconds = work()
        except Exception as exc:  # noqa: BLE001
            outcome, seconds = f"error: {exc!r}", 0.0
        secs = time.time() - start
        pool.give(token)
        with lock:
            results[key] = outcome
            elapsed[key] = secs
            cpu[key] = seconds
            try:
                if stage == 0:
                    released = after_baseline(key, outcome, secs)
                    if released is None:
                        stopped = True
                    else:
                        queue.extend((estimate, 1, k, w) for estimate, k, w in released)
            except Exception as exc:  # noqa: BLE001
                results[key] = f"error: {exc!r}"
                stopped = True
            finally:
                running -= 1
                lock.notify()

    with lock:
        while running or (queue and not stopped):
            if stopped or not queue or running >= jobs:
                lock.wait()
                continue
            # The wait for the shared pool leaves the lock free, so a run
            # released meanwhile can still go first.
            lock.release()
            try:
                token = pool.take()
            finally:
                lock.acquire()
            if stopped:
                pool.give(token)
                continue
            # Longest path first; baselines first among equals, then table order.
            queue.sort(key=lambda item: (-item[0], item[1]))
            _, stage, key, work = queue.pop(0)
            running += 1
            threading.Thread(target=worker, args=(stage, key, work, token), daemon=True).start()
    return results, elapsed, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.csv"))
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--ids", nargs="*", help="run only these rows of the table")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=3600,
                        help="wall seconds of one equivalence proof")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--proof-jobs", type=int,
                        help="workers of each equivalence proof (default: --jobs)")
    parser.add_argument("--times", help="build folder of an earlier suite run, to start the longest tests first")
    parser.add_argument("--baselines",
                        help="build folder of a suite run of this tree, whose clean runs are taken "
                             "as baselines")
    parser.add_argument("--pool", help="named pipe of job slots shared with other runners")
    parser.add_argument("--report")
    parser.add_argument("--waivers", default=str(ROOT / "dv" / "mutants" / "waivers.csv"))
    parser.add_argument("--equivalence", default=str(ROOT / "dv" / "mutants" / "equivalence.csv"))
    args = parser.parse_args()
    build_root = Path(args.build).resolve()
    report = Path(args.report) if args.report else build_root / "report.csv"

    with open(args.table) as handle:
        rows = [r for r in csv.DictReader(handle)
                if (not args.units or r["unit"] in args.units)
                and (not args.ids or r["id"] in args.ids)]
    if args.ids and len(rows) != len(set(args.ids)):
        print("FAIL: ids not in the table: "
              + ", ".join(sorted(set(args.ids) - {r["id"] for r in rows})))
        return 1
    if not rows:
        print("FAIL: no mutant selected")
        return 1
    proofs = {}
    if Path(args.equivalence).exists():
        with open(args.equivalence) as handle:
            proofs = {row["id"]: row for row in csv.DictReader(handle)}

    # A mutant can only be killed by a test that passes on the design itself.
    def baseline(test):
        work = build_root / ("base_" + test.replace("/", "_"))
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        for name in COPY_DIRS:
            shutil.copytree(ROOT / name, work / name, ignore=shutil.ignore_patterns("__pycache__"))
        return classify(work, test, args.timeout)

    # Clean runs of the suite on this very tree stand for the baseline of
    # their test when every run of that test is among them.
    tree = tree_digest() if args.baselines else None

    def earlier_pass(test):
        runs = [read_passed(run_dir(args.baselines, name, seed))
                for name, seed, _ in jobs_for("ci", [test])]
        if not runs or any(run is None or run[0] != tree for run in runs):
            return None
        return sum(run[1] for run in runs)

    # A row listed for a proof is proved first, because a mutant proved
    # equal to the design cannot fail its test. Its test runs only when the
    # proof does not hold.
    def one(row):
        work = build_root / f"m{int(row['id']):03d}"
        outcome = prepare(row, work)
        if outcome:
            return outcome, 0.0
        proof_cpu = 0.0
        if row["id"] in proofs:
            outcome, proof_cpu = prove(row, work, proofs[row["id"]], args.proof_jobs or args.jobs,
                                       args.proof_timeout)
            if outcome != "survived":
                return outcome, proof_cpu
        outcome, test_cpu = classify(work, row["test"], args.timeout, first_failure=True)
        return outcome, proof_cpu + test_cpu

    tests = sorted({row["test"] for row in rows})
    known = earlier_times(args.times)
    mutants_of = {test: [row for row in rows if row["test"] == test] for test in tests}

    # A mutant listed for a proof goes first, because the proof takes longer
    # than any test.
    def released(key, outcome, secs):
        if outcome != "survived":
            return None
        return [(secs + (args.timeout if row["id"] in proofs else 0), ("mutant", row["id"]),
                 lambda row=row: one(row)) for row in mutants_of[key[1]]]

    # A baseline is followed by its mutants, each about as long as the
    # baseline. Without earlier times the tests with more mutants go first.
    def baseline_estimate(test):
        proof = any(row["id"] in proofs for row in mutants_of[test])
        own = known.get(test.replace("/", "_"), 0.0)
        return 2 * own + len(mutants_of[test]) / 1000.0 + (args.timeout if proof else 0)

    reused = {test: secs for test in tests
              if args.baselines and (secs := earlier_pass(test)) is not None}
    starts = [(baseline_estimate(test), ("baseline", test), lambda test=test: baseline(test))
              for test in tests if test not in reused]
    ready = [task for test, secs in reused.items()
             for task in released(("baseline", test), "survived", secs)]
    outcomes, elapsed, cpu = run_pool(max(1, args.jobs), starts, released, ready, JobPool(args.pool))
    for test, secs in reused.items():
        outcomes[("baseline", test)] = "survived"
        elapsed[("baseline", test)] = secs
        cpu[("baseline", test)] = 0.0

    bases = {test: outcomes.get(("baseline", test), "not run") for test in tests}
    broken = [test for test, outcome in bases.items() if outcome != "survived"]
    for test in tests:
        secs = elapsed.get(("baseline", test), 0.0)
        if test in reused:
            print(f"baseline {test:<18} passes (the suite run of this tree in {args.baselines}, "
                  f"{secs:.0f} s)")
            continue
        print(f"baseline {test:<18} {'passes' if test not in broken else 'FAILS: ' + bases[test]}"
              f" ({secs:.0f} s, {cpu.get(('baseline', test), 0.0):.0f} s of CPU)")
    if broken:
        print("FAIL: mutants need tests that pass on the design: " + ", ".join(broken))
        return 1

    results = []
    for row in rows:
        outcome = outcomes.get(("mutant", row["id"]), "not run")
        results.append((row, outcome))
        secs = elapsed.get(("mutant", row["id"]), 0.0)
        print(f"mutant {row['id']:>3} {row['unit']:<12} {row['operator']:<15} {outcome:<17} ({secs:.0f} s, "
              f"{cpu.get(('mutant', row['id']), 0.0):.0f} s of CPU)", flush=True)
    crashed = [row["id"] for row, outcome in results if outcome == "not run" or outcome.startswith("error")]
    if crashed:
        print("FAIL: mutants not run to an outcome: " + ", ".join(crashed))
        return 1
    report.parent.mkdir(parents=True, exist_ok=True)
    with open(report, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "outcome"])
        for row, outcome in results:
            writer.writerow([row["id"], row["unit"], outcome])
    waived = {}
    if Path(args.waivers).exists():
        with open(args.waivers) as handle:
            waived = {row["id"]: row["reason"] for row in csv.DictReader(handle)}
    if len(waived) > 2:
        print(f"FAIL: {len(waived)} waivers, at most two are allowed")
        return 1
    done = ("killed", "proved-equivalent")
    killed = sum(1 for _, o in results if o in done)
    bad = [r["id"] for r, o in results if o not in done and r["id"] not in waived]
    for row, outcome in results:
        if outcome not in done and row["id"] in waived:
            print(f"mutant {row['id']:>3} waived ({outcome}): {waived[row['id']]}")
    proved = sum(1 for _, o in results if o == "proved-equivalent")
    waived_count = sum(1 for r, o in results if o not in done and r["id"] in waived)
    print(f"mutants: {killed - proved} killed, {proved} proved equivalent, "
          f"{waived_count} waived, {len(bad)} open")
    base_cpu = sum(seconds for key, seconds in cpu.items() if key[0] == "baseline")
    mutant_cpu = sum(seconds for key, seconds in cpu.items() if key[0] == "mutant")
    print(f"CPU time: {base_cpu:.0f} s in {len(tests) - len(reused)} baselines run "
          f"({len(reused)} taken from the suite), {mutant_cpu:.0f} s in mutants")
    if bad:
        print("not killed and not waived: " + ", ".join(bad))
    return 0 if not bad else 1


if __name__ == "__main__":
    sys.exit(main())
