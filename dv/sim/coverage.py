#!/usr/bin/env python3
"""Run a suite under Verilator and report line and branch coverage of the RTL
and the cover points of the test plan.

Every test.cfg of the suite runs all its seeds through run_verilator.sh. Test
directories with the same toplevel and filelist share one Verilator model. A
test.cfg may hold `verilator = no` with a reason in `verilator_reason`; such
directories are listed and not run. The run fails when a build or a test
fails, or when no coverage data appears.

All models are built side by side and every run starts as soon as its model
is there, in one pool of --jobs slots. Each model is verilated in one slot,
and its C++ is then compiled file by file, one slot per file, the largest
files of all models first, and linked. The objects of the Verilator runtime
are compiled once and linked into every model. A failed build fails every
run of its model. Results are printed in suite order once everything has
ended.

Coverage is counted in Verilator's coverage points: a line point stands for
a block of statements, a branch point for one arm of an if or case. Points
are counted once per source position, so a point is covered when any test
reaches it in any instance of its module, whatever the parameters.

Cover points are the labels of the `VY_COVER lines in dv/cover, named
module.label. Each must appear in the coverage data (Verilator's user points
under dv/cover) and be hit, unless dv/cover/exclusions.txt lists it with a
reason. A point in the data but not in the source list, an exclusion naming
no point or giving no reason, or a run with no user point at all fails too.
"""
import argparse
import collections
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_suite import ROOT, jobs_for, job_env, run_measured  # noqa: E402
from slots import JobPool  # noqa: E402

RUNNER = ROOT / "dv" / "sim" / "run_verilator.sh"
COVER_DIR = ROOT / "dv" / "cover"
EXCLUSIONS = COVER_DIR / "exclusions.txt"
COVER_INSTANCE = "u_cover"
KEY_FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
# Model code at -O1, as run_verilator.sh builds it
MAKE_SETTINGS = ["OPT_FAST=-O1"]
KINDS = ("line", "branch")


def run_job(name, seed, cfg, build, model):
    env = job_env(name, seed, cfg)
    env["VERILATOR_MODEL"] = str(model)
    # Left set from the calling shell, it would end every run before its tests.
    env.pop("VERILATOR_BUILD_ONLY", None)
    args = cfg.get("args", "").split()
    start = time.time()
    rc, out, cpu, _ = run_measured(
        [str(RUNNER), str(build), cfg["toplevel"], cfg["module"], cfg["filelist"], *args],
        cwd=ROOT, env=env)
    return rc, out, time.time() - start, cpu


def verilate(cfg, folder):
    """Verilate the model of a toplevel and filelist into folder/obj."""
    env = dict(os.environ, VERILATOR_BUILD_ONLY="verilate")
    env.pop("VERILATOR_MODEL", None)
    start = time.time()
    rc, out, cpu, _ = run_measured(
        [str(RUNNER), str(folder), cfg["toplevel"], cfg["module"], cfg["filelist"]],
        cwd=ROOT, env=env)
    return rc == 0, out, time.time() - start, cpu


def make_model(folder, *targets):
    """Make targets of the Verilator makefile in folder/obj, one job."""
    start = time.time()
    rc, out, cpu, _ = run_measured(
        ["make", "-s", "--no-print-directory", "-j", "1", "-C", str(folder / "obj"),
         "-f", "Vtop.mk", *MAKE_SETTINGS, *targets])
    return rc == 0, out, time.time() - start, cpu


# The makefile of a model knows its objects only once it is read, so a goal
# of our own prints them.
LIST_OBJECTS = ("vy-objects: ; @echo $(VM_PARALLEL_BUILDS) $(VK_PCH_H)"
                " $(VK_OBJS) $(VK_USER_OBJS) / $(VK_GLOBAL_OBJS)")


def model_objects(folder):
    """The precompiled headers and the objects of a verilated model, each
    object with the size of its source for the order of the compiles, and
    the names of the objects of the Verilator runtime."""
    proc = subprocess.run(
        ["make", "-s", "--no-print-directory", "-C", str(folder / "obj"), "-f", "Vtop.mk",
         f"--eval={LIST_OBJECTS}", "vy-objects"],
        capture_output=True, text=True)
    words = proc.stdout.split()
    if proc.returncode != 0 or len(words) < 3 or "/" not in words:
        raise RuntimeError(f"no object list from {folder / 'obj'}: {proc.stdout}{proc.stderr}")
    split = words.index("/")
    runtime = list(dict.fromkeys(words[split + 1:]))
    parallel, header = words[0], words[1]
    objects = list(dict.fromkeys(words[2:split] + runtime))
    headers = [f"{header}.fast.gch", f"{header}.slow.gch"] if parallel == "1" else []
    sizes = {}
    for name in objects:
        source = folder / "obj" / (name[:-2] + ".cpp")
        if source.is_file():
            sizes[name] = source.stat().st_size
        elif name.endswith("__ALL.o"):
            sizes[name] = sum(path.stat().st_size for path in (folder / "obj").glob("*.cpp"))
        else:
            sizes[name] = 0
    return headers, sizes, runtime


def compile_command(folder, name):
    """The command that the makefile in folder/obj gives for one object."""
    proc = subprocess.run(
        ["make", "-n", "-s", "--no-print-directory", "-C", str(folder / "obj"), "-f", "Vtop.mk",
         *MAKE_SETTINGS, name],
        capture_output=True, text=True)
    return proc.stdout.strip() if proc.returncode == 0 else None


def share_object(source, target):
    """Put an object of another model, with its dependency file, in target."""
    for path in (source, source.with_suffix(".d")):
        if path.is_file():
            destination = target / path.name
            destination.unlink(missing_ok=True)
            try:
                os.link(path, destination)
            except OSError:
                shutil.copy2(path, destination)


class Task:
    """One build step or run, with the slots it holds and what it waits for.

    A task with an expand hook returns, once it has ended, further tasks for
    the pool, and may add them to what other tasks wait for.
    """

    def __init__(self, rank, slots, work, failed, after=(), expand=None):
        self.rank = rank
        self.slots = slots
        self.work = work
        self.failed = failed
        self.after = list(after)
        self.expand = expand
        self.result = None


def schedule(tasks, slots, pool=None):
    """Run every task once the tasks it waits for have ended, lowest rank
    first, never holding more than the given slots at a time, nor more than
    the shared job pool gives."""
    lock = threading.Condition()
    pending = list(tasks)
    finished = set()
    free = slots
    running = 0
    pool = pool or JobPool()

    def ready_first():
        ready = [t for t in pending if all(id(a) in finished for a in t.after)]
        ready.sort(key=lambda task: task.rank)
        return ready[0] if ready else None

    def worker(task, tokens):
        nonlocal free, running
        try:
            task.result = task.work()
        except Exception as exc:  # noqa: BLE001
            task.result = (task.failed, f"FAIL: {exc!r}", 0.0, 0.0)
        finally:
            for token in tokens:
                pool.give(token)
            with lock:
                # The new tasks join before this one counts as ended, so
                # that nothing waiting for them starts early.
                if task.expand:
                    pending.extend(task.expand(task))
                free += task.slots
                running -= 1
                finished.add(id(task))
                lock.notify()

    with lock:
        while pending or running:
            # Strictly in rank order, so that a wide compile is not starved by
            # narrow tasks. A task wider than the pool runs alone.
            start = ready_first()
            if start is None or (start.slots > free and running > 0):
                lock.wait()
                continue
            # The wait for the shared pool leaves the lock free, and the task
            # that ranks first once a slot is there is the one started.
            lock.release()
            try:
                tokens = [pool.take() for _ in range(min(start.slots, slots))]
            finally:
                lock.acquire()
            start = ready_first()
            if start.slots > free and running > 0:
                for token in tokens:
                    pool.give(token)
                continue
            pending.remove(start)
            free -= start.slots
            running += 1
            threading.Thread(target=worker, args=(start, tokens), daemon=True).start()


def point_lines(path):
    """The point lines of a coverage file. Any line other than a point, a
    comment or a blank line stops the run, so that no point is dropped."""
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("C '"):
            yield line
        elif line.strip() and not line.startswith("#"):
            raise SystemExit(f"FAIL: line {number} of {path} not understood: {line[:80]!r}")


def read_points(path):
    """Yield (file, key, kind, count) for every point of a coverage file."""
    for line in point_lines(path):
        body, count = line[3:].rsplit("' ", 1)
        fields = dict(KEY_FIELD.findall(body))
        kind = fields.get("t")
        if kind not in KINDS:
            continue
        source = Path(os.path.normpath(fields.get("f", "")))
        key = (source, fields.get("l"), fields.get("n"), kind, fields.get("o"))
        yield source, key, kind, int(count)


def source_points():
    """Every cover point named in dv/cover, as module.label.

    Verilator keeps one point for a cover line inside a generate loop,
    whatever the number of iterations, so such a line is refused.
    """
    module_re = re.compile(r"^\s*module\s+(\w+)")
    loop_re = re.compile(r"\bfor\s*\(\s*genvar\b")
    cover_re = re.compile(r"`VY_COVER\(\s*(\w+)")
    points = []
    for path in sorted(COVER_DIR.glob("*.sv")):
        module = None
        depth = 0
        loops = []
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = line.split("//", 1)[0]
            found = module_re.match(code)
            if found:
                module, depth, loops = found.group(1), 0, []
            if loop_re.search(code):
                loops.append(depth)
            for label in cover_re.findall(code):
                if module is None:
                    raise SystemExit(f"{path}:{number}: cover point outside a module")
                if loops:
                    raise SystemExit(f"{path}:{number}: cover point inside a generate loop")
                points.append(f"{module}.{label}")
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            while loops and depth <= loops[-1]:
                loops.pop()
    duplicates = sorted({p for p in points if points.count(p) > 1})
    if duplicates:
        raise SystemExit(f"cover points named twice: {duplicates}")
    return points


def load_exclusions():
    """Point name -> reason, from the exclusion list."""
    out = {}
    if not EXCLUSIONS.exists():
        return out
    for line in EXCLUSIONS.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, _, reason = line.partition(" ")
        out[name] = reason.strip()
    return out


def user_point_name(fields):
    """module.label of a user point, from its hierarchy below the cover instance."""
    module = fields.get("page", "").split("/", 1)[-1]
    parts = fields.get("h", "").split(".")
    if COVER_INSTANCE not in parts:
        return None
    inner = parts[len(parts) - parts[::-1].index(COVER_INSTANCE):]
    return ".".join([module] + inner)


def read_user_points(dat_files):
    """Hit counts of the cover points in dv/cover, the runs that hit each, and
    the hit counts of the design's own cover properties."""
    plan, design, odd, runs = {}, {}, [], {}
    cover_dir = COVER_DIR.resolve()
    rtl = (ROOT / "rtl").resolve()
    for dat in dat_files:
        for line in point_lines(dat):
            body, count = line[3:].rsplit("' ", 1)
            fields = dict(KEY_FIELD.findall(body))
            if fields.get("t") != "user":
                continue
            source = Path(os.path.normpath(fields.get("f", "")))
            source = source if source.is_absolute() else (dat.parent / source)
            source = source.resolve()
            if source.is_relative_to(cover_dir):
                name = user_point_name(fields)
                if name is None:
                    odd.append(fields.get("h", "?"))
                    continue
                plan[name] = plan.get(name, 0) + int(count)
                if int(count) > 0:
                    runs.setdefault(name, set()).add(dat.parent.parent.name)
            elif source.is_relative_to(rtl):
                name = f"{fields.get('page', '').split('/', 1)[-1]}.{fields.get('o', '?')}"
                design[name] = design.get(name, 0) + int(count)
    return plan, design, odd, runs


def report_points(dat_files, out_path=None):
    """Print every cover point with its hits; return the number of faults."""
    try:
        expected = source_points()
    except SystemExit as exc:
        print(f"FAIL: cover point source list: {exc}")
        return 1
    exclusions = load_exclusions()
    plan, design, odd, runs = read_user_points(dat_files)
    faults = 0
    if not expected:
        print(f"FAIL: no cover point in {COVER_DIR}")
        return 1
    if not plan:
        print("FAIL: no cover point of dv/cover in the coverage data")
        return 1
    for hier in odd:
        print(f"FAIL: user point {hier} outside a {COVER_INSTANCE} instance")
        faults += 1
    for name in sorted(set(plan) - set(expected)):
        print(f"FAIL: cover point {name} in the data but not in the source list")
        faults += 1
    for name in sorted(set(exclusions) - set(expected)):
        print(f"FAIL: exclusion {name} names no cover point")
        faults += 1
    for name in sorted(n for n, reason in exclusions.items() if not reason):
        print(f"FAIL: exclusion {name} gives no reason")
        faults += 1
    hit = excluded = 0
    rows = []
    for name in expected:
        if name not in plan:
            verdict = "MISSING"
            faults += 1
        elif plan[name] > 0:
            verdict = "hit"
            hit += 1
        elif name in exclusions:
            verdict = "excluded"
            excluded += 1
        else:
            verdict = "NOT HIT"
            faults += 1
        rows.append((name, plan.get(name, "-"), verdict, exclusions.get(name, ""),
                     " ".join(sorted(runs.get(name, [])))))
    print("cover points not hit, excluded or missing:")
    for name, count, verdict, reason, _ in rows:
        if verdict != "hit" or reason:
            print(f"  {name:56s} {count!s:>8s}  {verdict}" + (f" ({reason})" if reason else ""))
    missing = sum(1 for name in expected if name not in plan)
    unhit = len(expected) - hit - excluded - missing
    print(f"cover points: {hit} of {len(expected)} hit, {excluded} excluded, {unhit} not hit, "
          f"{missing} missing from the data")
    if design:
        reached = sum(1 for v in design.values() if v > 0)
        print(f"design cover properties (reported, not gated): {reached} of {len(design)} reached")
        for name in sorted(design):
            if design[name] == 0:
                print(f"  {name} not reached")
    if out_path:
        Path(out_path).write_text("".join(f"{n:56s} {c!s:>8s}  {v:8s} {r}\n" for n, c, v, _, r in rows))
    if faults:
        print(f"FAIL: {faults} cover point faults")
    return faults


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
    return total, check_design_files(per_file)


# Design files that hold no statement and so no coverage point.
NO_POINTS = {
    "rtl/jet/vy_jet_sort.sv": "instances only",
    "rtl/tower/vy_tower_pkg.sv": "types and constants only",
    "rtl/clus/vy_cluster_pkg.sv": "types and constants only",
    "rtl/trig/vy_trig_tables_pkg.sv": "constant tables only",
    "rtl/trig/vy_mass_tables_pkg.sv": "constant tables only",
}


def design_files(filelist=ROOT / "rtl" / "vy_l1t.f"):
    """Source files of the whole design, through nested -F lists."""
    files = []
    for line in filelist.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if line.startswith("-F"):
            files += design_files(filelist.parent / line.split()[1])
        elif line and not line.startswith(("+", "-")):
            files.append((filelist.parent / line).resolve().relative_to(ROOT.resolve()).as_posix())
    return files


def check_design_files(seen):
    """Count the design files that have no coverage point and are not listed
    in NO_POINTS with their reason, or are listed there and have points, so
    that no file leaves the totals unseen. seen holds the files with points."""
    faults = 0
    for name in design_files():
        if name not in seen and name not in NO_POINTS:
            print(f"FAIL: design file {name} has no coverage point in any model")
            faults += 1
        elif name in seen and name in NO_POINTS:
            print(f"FAIL: design file {name} has coverage points but is listed as having none")
            faults += 1
    for name, reason in NO_POINTS.items():
        if name not in seen:
            print(f"no coverage point: {name} ({reason})")
    return faults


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
    parser.add_argument("--pool", help="named pipe of job slots shared with other runners")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    if args.report_only:
        dat_files = sorted(Path(args.build).resolve().glob("*/seed*/coverage.dat"))
        result = report(dat_files) if dat_files else None
        if result is None:
            print(f"FAIL: no coverage data of any RTL file in {args.build}")
            return 1
        total, faults = result
        faults += report_points(dat_files, Path(args.build) / "cover_points.txt")
        return 0 if meets_minimum(total, args) and not faults else 1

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

    # BUILDS AND RUNS
    # Every model is verilated in one slot, the largest group first. Once a
    # model is verilated, its precompiled headers, then its objects, then
    # the link join the pool, one slot each. Objects go ahead of every run,
    # the largest model first and within it the largest file first, so the
    # top-level model, whose verilation ends last, takes each slot that
    # frees up until it is built, and the small models and their runs fill
    # the pool meanwhile. The objects of the Verilator runtime, whose source
    # lies outside the model, are compiled once, ahead of every model object,
    # because every link waits for them. Runs go last, in group order, the
    # largest group first.
    order = sorted(groups, key=lambda key: -len(groups[key]))
    steps = []
    builds = {}
    runs = []
    # The first model verilated compiles the runtime objects, and the others
    # link its copy of each object whose compile command is the same as
    # theirs. That saves about 35 s of CPU time a model.
    runtime = {}

    def expand_model(task):
        """The compile tasks of a verilated model, each one slot."""
        link = task.link
        if not task.result[0]:
            return []
        if task.listing is None:
            link.error = task.list_error
            return []
        headers, sizes, commands = task.listing
        for name, command in commands.items():
            owner = runtime.get(name)
            if owner and command and owner[0] == command:
                link.shared.append((name, owner[1], owner[2]))
                link.after.append(owner[2])
                del sizes[name]
        total = sum(sizes.values())
        first = []
        if headers:
            first = [Task((1, 0, -total), 1, lambda: make_model(task.folder, *headers), False)]
        objects = {name: Task((1, 1, -total, -size, name), 1,
                              lambda name=name: make_model(task.folder, name), False, after=first)
                   for name, size in sizes.items()}
        for name, command in commands.items():
            if command and name in objects and name not in runtime:
                # Every link waits for these, so they go ahead of the model's
                # own objects, and they need no precompiled header.
                objects[name].rank = (1, 0, 0, name)
                objects[name].after = []
                runtime[name] = (command, task.folder, objects[name])
        link.parts = first + list(objects.values())
        link.after.extend(link.parts)
        return link.parts

    def link_work(link):
        verilated, out, secs, cpu = link.verilate.result
        if not verilated:
            return False, out, secs, cpu
        if link.error:
            return False, out + link.error, secs, cpu
        failed = [part for part in link.parts if not part.result[0]]
        failed += [task for _, _, task in link.shared if not task.result[0]]
        secs += sum(part.result[2] for part in link.parts)
        cpu += sum(part.result[3] for part in link.parts)
        if failed:
            return False, out + "".join(part.result[1] for part in failed), secs, cpu
        for name, folder, _ in link.shared:
            share_object(folder / "obj" / name, link.folder / "obj")
        built, more, more_secs, more_cpu = make_model(link.folder)
        built = built and (link.folder / "obj" / "Vtop").is_file()
        return built, out + more, secs + more_secs, cpu + more_cpu

    def verilate_and_list(step, cfg):
        """Verilate a model, then read its objects and the compile commands
        of its runtime objects, outside the lock of the pool."""
        result = verilate(cfg, step.folder)
        step.listing, step.list_error = None, None
        if result[0]:
            try:
                headers, sizes, runtime_objects = model_objects(step.folder)
                step.listing = (headers, sizes, {name: compile_command(step.folder, name)
                                                 for name in runtime_objects})
            except Exception as exc:  # noqa: BLE001
                step.list_error = f"FAIL: {exc}"
        return result

    for position, key in enumerate(order):
        toplevel, filelist = key
        members = groups[key]
        folder = build_root / "model" / (toplevel + "." + filelist.replace("/", "_"))
        cfg = members[0][2]
        step = Task((0, position), 1, None, False, expand=expand_model)
        step.work = lambda step=step, cfg=cfg: verilate_and_list(step, cfg)
        step.folder = folder
        step.listing = None
        step.list_error = "FAIL: model not verilated"
        build = Task((1, -1), 1, None, False, after=[step])
        build.work = lambda build=build: link_work(build)
        build.verilate = step
        build.folder = folder
        build.parts = []
        build.shared = []
        build.error = None
        step.link = build
        builds[key] = build
        for index, (name, seed, cfg) in enumerate(members):
            run_dir = build_root / name.replace("/", "_") / f"seed{seed}"

            def work(name=name, seed=seed, cfg=cfg, run_dir=run_dir, build=build, toplevel=toplevel):
                if not build.result[0]:
                    return 1, f"FAIL: model of {toplevel} did not build, see {build.folder}", 0.0, 0.0
                return run_job(name, seed, cfg, run_dir, build.folder / "obj")

            task = Task((2, position, index), 1, work, 1, after=[build])
            task.key = (name, seed)
            task.group = key
            runs.append(task)
        steps.append(step)
    schedule(steps + list(builds.values()) + runs, max(1, args.jobs), JobPool(args.pool))

    # RESULTS IN SUITE ORDER
    total_cpu = 0.0
    for key, members in groups.items():
        build = builds[key]
        built, out, secs, cpu = build.result
        print(f"== model {key[0]} ({key[1]}): {'built' if built else 'FAILED'} "
              f"({secs:.0f} s of build jobs, {cpu:.0f} s of CPU)")
        total_cpu += cpu
        if not built:
            for line in out.splitlines():
                print(f"   {line}")
        for task in (t for t in runs if t.group == key):
            name, seed = task.key
            rc, out, secs, cpu = task.result
            total_cpu += cpu
            status = "ok" if rc == 0 else "FAILED"
            print(f"== {name} seed {seed}: {status} ({secs:.0f} s, {cpu:.0f} s of CPU)")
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
    result = report(dat_files) if dat_files else None
    if result is None:
        print("FAIL: no coverage data of any RTL file")
        return 1
    total, faults = result
    runs = sum(len(m) for m in groups.values())
    print(f"suite {args.suite}: {runs - failures} of {runs} runs clean, "
          f"{len(skipped)} test directories not run under Verilator, {total_cpu:.0f} s of CPU "
          f"in builds and runs")
    if faults:
        failures += 1
    if not meets_minimum(total, args):
        failures += 1
    if report_points(dat_files, build_root / "cover_points.txt"):
        failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
