#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

These are deliberate test bugs, applied only to copies under the build folder.
A mutant is killed when its test fails (a failed check, an assertion or the
testbench's cycle watchdog). A build error, a wall-clock time-out or a run
that fails with every test passed and no assertion message is not a kill. A
mutant listed in equivalence.csv is proved equal to the design on the
synthesis view of its unit (a miter of both, reduced by signal
correspondence in ABC and finished by its sequential prover), or by a
SymbiYosys proof that the line it changes never decides, and runs its test
only when the proof does not hold. At most two survivors may be waived.

A mutant run ends at its first failed test or assertion, because one
failure kills the mutant: each seed ends its tests there, and later seeds
do not start. Every test still runs in the baselines.

Proofs, baselines and mutants share one pool of --jobs workers, and each
takes one worker. The proofs need no baseline, so they start at once, ahead
of everything else and the longest first. A baseline starts by its earlier
time (--times) and releases the mutants of its test, and the test of a row
whose proof did not hold waits for the same baseline. The pool always starts
the waiting run with the longest path to the end of the run, and a failed
baseline stops every run not yet started.

With --baselines, a test whose every run passed in that suite build folder
on a tree identical to this one takes that result as its baseline and is not
run again.
"""
import argparse
import csv
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "sim"))
from check_results import ASSERT_PATTERN, INIT_PATTERN, load_known  # noqa: E402
from run_suite import TREE_DIRS as COPY_DIRS  # noqa: E402
from run_suite import jobs_for, read_passed, run_dir, run_measured, tree_digest  # noqa: E402
from slots import JobPool, Task, schedule  # noqa: E402

TABLES = ROOT / "dv" / "mutants"
# Wall seconds of a test run and of an equivalence proof
TIMEOUT = 900
PROOF_TIMEOUT = 3600


def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPY_DIRS:
        shutil.copytree(ROOT / name, work / name, ignore=shutil.ignore_patterns("__pycache__"))


def prepare(row, work):
    copy_tree(work)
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


def prove(row, work, spec, timeout):
    """Prove a mutant equal to the design on the unit named in its row, or,
    for a row whose top is 'sby', by the named SymbiYosys proof that the line
    it changes never decides. A proof past the time-out proves nothing."""
    if spec["top"] == "sby":
        config = ROOT / spec["files"]
        finished = run_limited(["sby", "-f", "-j", "1", "--prefix", str(work / "proof"),
                                config.name], config.parent, timeout)
        (work / "equivalence.log").write_text(finished[1] if finished else "time-out\n")
        return ("proved-equivalent" if finished and finished[0] == 0 else "survived",
                finished[2] if finished else 0.0)
    if row["file"] not in spec["files"].split():
        # Without the changed file both sides would be the design itself.
        return f"error: {row['file']} is not among the files of its proof", 0.0
    folder = work / "equivalence"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    include = ROOT / "rtl" / "common"

    def read(side, tree):
        files = " ".join(str(tree / name) for name in spec["files"].split())
        return (f"read_slang -D SYNTHESIS -I {include} {files} --top {spec['top']}\n"
                f"prep -top {spec['top']}\n"
                "flatten\n"
                f"rename {spec['top']} {side}\n"
                f"hierarchy -top {side}\n")

    # MITER OF DESIGN AND MUTANT
    (folder / "miter.ys").write_text(
        read("gold", ROOT) + "design -stash gold\n"
        + read("gate", work) + "design -copy-from gold -as gold gold\n"
        "miter -equiv -flatten gold gate miter\n"
        "hierarchy -top miter\n"
        "async2sync\n"
        "dffunmap\n"
        "opt_clean\n"
        "write_rtlil miter_split.il\n")
    # The miter leaves the two copies of a register with unrelated initial
    # values. Each register pair takes one shared free value in the first
    # clock instead, so a register without reset starts equal on both sides.
    (folder / "aig.ys").write_text(
        "read_rtlil miter.il\n"
        "hierarchy -top miter\n"
        "check -assert\n"
        "setundef -undriven -anyseq\n"
        "dffunmap\n"
        "aigmap\n"
        "techmap\n"
        "simplemap\n"
        "aigmap\n"
        "write_aiger -zinit -map miter.aim miter.aig\n")
    # Signal correspondence merges the register pairs and nodes that are
    # equal in every reachable state, and the sequential prover decides what
    # is left. A row that is not equivalent can keep the prover busy for a
    # long time, so a bounded check of a few clocks goes first.
    steps = [["yosys", "-q", "-l", "miter.log", "miter.ys"],
             "share",
             ["yosys", "-q", "-l", "aig.log", "aig.ys"],
             ["yosys-abc", "-c", "read_aiger miter.aig; print_stats; &get -n; &scorr; &put; "
                                 "print_stats; write_aiger reduced.aig"],
             ["yosys-abc", "-c", f"read_aiger reduced.aig; bmc3 -F {BMC_FRAMES} -T {BMC_SECONDS}"],
             ["yosys-abc", "-c", "read_aiger reduced.aig; dprove"]]
    deadline = time.time() + timeout
    cpu = 0.0
    log = []
    verdict = "FAIL\n"
    for step in steps:
        if step == "share":
            text, pairs, alone = share_initial_state((folder / "miter_split.il").read_text())
            (folder / "miter.il").write_text(text)
            log.append(f"{pairs} register pairs share their initial value, {alone} registers alone\n")
            continue
        finished = run_limited(step, folder, max(1.0, deadline - time.time()))
        if finished is None:
            verdict = "time-out\n"
            break
        cpu += finished[2]
        log.append(finished[1])
        if finished[0] != 0 or COUNTER_EXAMPLE.search(finished[1]):
            break
        if step[0] == "yosys-abc" and proof_holds(finished[1]):
            verdict = "PASS\n"
    log.append(verdict)
    (work / "equivalence.log").write_text("".join(log))
    return ("proved-equivalent" if log[-1] == "PASS\n" else "survived"), cpu



BMC_FRAMES = 3
BMC_SECONDS = 120
COUNTER_EXAMPLE = re.compile(r"^Output \d+ of miter .* was asserted in frame", re.M)

# ABC's verdicts on the miter: the sequential prover's, and the one of its
# combinational check when no register is left.
PROOF_VERDICTS = (re.compile(r"^Networks are equivalent\.", re.M),
                  re.compile(r"^The network has no latches\. Running CEC\.\n"
                             r"UNSATISFIABLE\b", re.M))


def proof_holds(output):
    return any(pattern.search(output) for pattern in PROOF_VERDICTS)


FLOP_CELL = re.compile(r"^  cell (\$dff|\$ff) (\S+)\n(.*?)^  end\n", re.S | re.M)


def share_initial_state(text):
    """Give each register of the design and its namesake in the mutant one
    shared free value in the first clock. The registers themselves start at
    zero, which that clock hides. Returns the miter, the number of pairs and
    the number of registers left without a partner."""
    flops = {}
    for match in FLOP_CELL.finditer(text):
        body = match.group(3)
        output = re.search(r"^    connect \\Q (.+)$", body, re.M).group(1)
        width = int(re.search(r"^    parameter \\WIDTH (\d+)$", body, re.M).group(1))
        flops[match.group(2)] = (match.start(), match.end(), output, width)
    pairs = []
    for name, (_, _, _, width) in flops.items():
        if name.startswith("$flatten\\gold."):
            other = "$flatten\\gate." + name[len("$flatten\\gold."):]
            if other in flops and flops[other][3] == width:
                pairs.append((name, other, width))

    clock = "\\in_clk_i"
    wires = ["  attribute \\init 1'1\n  wire $shared$first\n"]
    cells = ["  cell $dff $shared$first_flop\n    parameter \\WIDTH 1\n"
             f"    parameter \\CLK_POLARITY 1\n    connect \\CLK {clock}\n"
             "    connect \\D 1'0\n    connect \\Q $shared$first\n  end\n"]
    edits = {}
    for index, (gold, gate, width) in enumerate(pairs):
        value = f"$shared$value{index}"
        wires.append(f"  wire width {width} {value}\n")
        cells.append(f"  cell $anyseq $shared$any{index}\n    parameter \\WIDTH {width}\n"
                     f"    connect \\Y {value}\n  end\n")
        for side, name in (("gold", gold), ("gate", gate)):
            start, end, output, _ = flops[name]
            state = f"$shared${side}{index}"
            wires.append(f"  attribute \\init {width}'{'0' * width}\n  wire width {width} {state}\n")
            cells.append(f"  cell $mux $shared$select_{side}{index}\n    parameter \\WIDTH {width}\n"
                         f"    connect \\A {state}\n    connect \\B {value}\n"
                         f"    connect \\S $shared$first\n    connect \\Y {output}\n  end\n")
            body = text[start:end].replace(f"    connect \\Q {output}\n", f"    connect \\Q {state}\n")
            edits[start] = (end, body)

    pieces = []
    last = 0
    for start in sorted(edits):
        end, body = edits[start]
        pieces += [text[last:start], body]
        last = end
    pieces.append(text[last:])
    text = "".join(pieces)
    if clock not in text:
        raise ValueError("the miter has no clock input in_clk_i")
    head = text.index("module \\miter\n") + len("module \\miter\n")
    tail = text.index("\nend\n", head) + 1
    return (text[:head] + "".join(wires) + text[head:tail] + "".join(cells) + text[tail:],
            len(pairs), len(flops) - 2 * len(pairs))


def run_limited(command, cwd, timeout):
    """Run a command in a session of its own. Past the time-out the command
    and every process below it are killed, simulator and solvers included,
    and None is returned instead of (exit code, output, CPU seconds)."""
    try:
        code, output, cpu, _ = run_measured(command, timeout=timeout, cwd=cwd, start_new_session=True)
    except subprocess.TimeoutExpired:
        return None
    return code, output, cpu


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
    known = load_known(ROOT / "dv" / "known_failures.txt")
    failed = False
    found = False
    for results in build.rglob("results.xml"):
        found = True
        for case in ET.parse(results).getroot().iter("testcase"):
            if f"{case.get('classname')}.{case.get('name')}" in known:
                continue
            if case.find("failure") is not None or case.find("error") is not None:
                failed = True
    logs = "".join(p.read_text(errors="replace") for p in build.rglob("sim.log"))
    if failed or ASSERT_PATTERN.search(logs) or INIT_PATTERN.search(logs):
        return "killed"
    # No results at all: a build error, a crash or the time-out of the test
    # directory, none of which is a kill.
    if not found:
        return "no-result"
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", nargs="*", help="run only these rows of the table")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--times", help="build folder of an earlier suite run, to start the longest tests first")
    parser.add_argument("--baselines",
                        help="build folder of a suite run of this tree, whose clean runs are taken "
                             "as baselines")
    parser.add_argument("--pool", help="folder of job slots shared with other runners")
    args = parser.parse_args()
    build_root = Path(args.build).resolve()

    if args.ids:
        args.ids = [name for item in args.ids for name in item.split(",") if name]
    with open(TABLES / "mutants.csv") as handle:
        rows = [r for r in csv.DictReader(handle) if not args.ids or r["id"] in args.ids]
    if args.ids and len(rows) != len(set(args.ids)):
        print("FAIL: ids not in the table: "
              + ", ".join(sorted(set(args.ids) - {r["id"] for r in rows})))
        return 1
    if not rows:
        print("FAIL: no mutant selected")
        return 1
    proofs = {}
    if (TABLES / "equivalence.csv").exists():
        with open(TABLES / "equivalence.csv") as handle:
            proofs = {row["id"]: row for row in csv.DictReader(handle)}

    # A mutant can only be killed by a test that passes on the design itself.
    def baseline(test):
        work = build_root / ("base_" + test.replace("/", "_"))
        copy_tree(work)
        return classify(work, test, TIMEOUT)

    # Clean runs of the suite on this very tree stand for the baseline of
    # their test when every run of that test is among them.
    tree = tree_digest() if args.baselines else None

    def earlier_pass(test):
        runs = [read_passed(run_dir(args.baselines, name, seed))
                for name, seed, _ in jobs_for("ci", [test])]
        if not runs or any(run is None or run[0] != tree for run in runs):
            return None
        return sum(run[1] for run in runs)

    def work_folder(row):
        return build_root / f"m{int(row['id']):03d}"

    # A row listed for a proof is proved first, because a mutant proved
    # equal to the design cannot fail its test. The proof needs no baseline,
    # so it starts at once, and the test of the row runs only when the proof
    # does not hold.
    def proof(row):
        outcome = prepare(row, work_folder(row))
        if outcome:
            return outcome, 0.0
        return prove(row, work_folder(row), proofs[row["id"]], PROOF_TIMEOUT)

    def mutant(row, prepared=False):
        if not prepared:
            outcome = prepare(row, work_folder(row))
            if outcome:
                return outcome, 0.0
        return classify(work_folder(row), row["test"], TIMEOUT, first_failure=True)

    tests = sorted({row["test"] for row in rows})
    known = earlier_times(args.times)
    mutants_of = {test: [row for row in rows if row["test"] == test] for test in tests}
    proved = {}
    baselines = {}
    runs = {}
    passed = set()
    waiting = {test: [] for test in tests}

    # The pool starts the longest task first, by the seconds it is expected
    # to take, then proofs, baselines and mutants in that order.
    def task(seconds, order, work, then=None):
        return Task(work, (-seconds, order), then=then, failed="not run")

    # A mutant runs about as long as its baseline.
    def test_task(row, prepared=False):
        own = known.get(row["test"].replace("/", "_"), 0.0)
        runs[row["id"]] = task(own, 2, lambda: mutant(row, prepared))
        return runs[row["id"]]

    # A failed baseline stops every run not yet started.
    def baseline_ended(test, ended):
        if ended.result != "survived":
            return None
        passed.add(test)
        released = [test_task(row) for row in mutants_of[test] if row["id"] not in proofs]
        released += [test_task(row, prepared=True) for row in waiting[test]]
        waiting[test] = []
        return released

    def proof_ended(row, ended):
        if ended.result != "survived":
            return []
        if row["test"] in passed:
            return [test_task(row, prepared=True)]
        waiting[row["test"]].append(row)
        if row["test"] not in baselines:
            return [baseline_task(row["test"])]
        return []

    # A baseline is followed by its mutants, each about as long as the
    # baseline. Without earlier times the tests with more mutants go first.
    # A test whose every row is listed for a proof needs its baseline only
    # once one of those proofs does not hold.
    def baseline_task(test):
        own = known.get(test.replace("/", "_"), 0.0)
        baselines[test] = task(2 * own + len(mutants_of[test]) / 1000.0, 1, lambda: baseline(test),
                               lambda ended: baseline_ended(test, ended))
        return baselines[test]

    # The proofs are the longest jobs, so they start ahead of every test,
    # the longest first by the seconds given in their rows.
    def proof_task(row):
        seconds = 2 * TIMEOUT + float(proofs[row["id"]].get("seconds") or 0)
        proved[row["id"]] = task(seconds, 0, lambda: proof(row), lambda ended: proof_ended(row, ended))
        return proved[row["id"]]

    reused = {test: secs for test in tests
              if args.baselines and (secs := earlier_pass(test)) is not None}
    passed.update(reused)
    tasks = [proof_task(row) for row in rows if row["id"] in proofs]
    tasks += [baseline_task(test) for test in tests if test not in reused
              and any(row["id"] not in proofs for row in mutants_of[test])]
    tasks += [test_task(row) for test in reused for row in mutants_of[test]
              if row["id"] not in proofs]
    schedule(tasks, max(1, args.jobs), JobPool(args.pool))

    for test in tests:
        if test in reused:
            print(f"baseline {test:<18} passes (the suite run of this tree in {args.baselines}, "
                  f"{reused[test]:.0f} s)")
        elif test not in baselines:
            print(f"baseline {test:<18} not needed (every row of the test proved equivalent)")
        else:
            ended = baselines[test]
            state = "passes" if ended.result == "survived" else "FAILS: " + ended.result
            print(f"baseline {test:<18} {state} ({ended.seconds:.0f} s, {ended.cpu:.0f} s of CPU)")
    broken = [test for test, ended in baselines.items() if ended.result != "survived"]
    if broken:
        print("FAIL: mutants need tests that pass on the design: " + ", ".join(broken))
        return 1

    # A proof that holds, or fails to run, is the outcome of its row.
    results = []
    mutant_cpu = 0.0
    for row in rows:
        steps = [ended for ended in (proved.get(row["id"]), runs.get(row["id"])) if ended]
        outcome = runs[row["id"]].result if row["id"] in runs else "not run"
        if row["id"] in proved and proved[row["id"]].result != "survived":
            outcome = proved[row["id"]].result
        results.append((row, outcome))
        cpu = sum(ended.cpu for ended in steps)
        mutant_cpu += cpu
        print(f"mutant {row['id']:>3} {row['unit']:<12} {row['operator']:<15} {outcome:<17} "
              f"({sum(ended.seconds for ended in steps):.0f} s, {cpu:.0f} s of CPU)", flush=True)
    crashed = [row["id"] for row, outcome in results if outcome == "not run" or outcome.startswith("error")]
    if crashed:
        print("FAIL: mutants not run to an outcome: " + ", ".join(crashed))
        return 1
    report = build_root / "report.csv"
    report.parent.mkdir(parents=True, exist_ok=True)
    with open(report, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "outcome"])
        for row, outcome in results:
            writer.writerow([row["id"], row["unit"], outcome])
    waived = {}
    if (TABLES / "waivers.csv").exists():
        with open(TABLES / "waivers.csv") as handle:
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
    equal = sum(1 for _, o in results if o == "proved-equivalent")
    waived_count = sum(1 for r, o in results if o not in done and r["id"] in waived)
    print(f"mutants: {killed - equal} killed, {equal} proved equivalent, "
          f"{waived_count} waived, {len(bad)} open")
    base_cpu = sum(ended.cpu for ended in baselines.values())
    print(f"CPU time: {base_cpu:.0f} s in {len(baselines)} baselines run "
          f"({len(reused)} taken from the suite), {mutant_cpu:.0f} s in mutants")
    if bad:
        print("not killed and not waived: " + ", ".join(bad))
    return 0 if not bad else 1


if __name__ == "__main__":
    sys.exit(main())
