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
import types
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_suite import ROOT, jobs_for, job_env, run_dir, run_measured  # noqa: E402
from slots import JobPool, Task, schedule  # noqa: E402

RUNNER = ROOT / "dv" / "sim" / "run_verilator.sh"
COVER_DIR = ROOT / "dv" / "cover"
EXCLUSIONS = COVER_DIR / "exclusions.txt"
COVER_INSTANCE = "u_cover"
KEY_FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
# Model code at -O1, as run_verilator.sh builds it
MAKE_SETTINGS = ["OPT_FAST=-O1"]
KINDS = ("line", "branch")
# Lowest total coverage that passes, in percent
MINIMUM = {"line": 90.0, "branch": 90.0}
# Results of a step or run that ended in an error or never started
BUILD_FAILED = (False, "FAIL: the build step ended in an error or never started\n")
RUN_FAILED = (1, "FAIL: the run ended in an error or never started\n")


def run_job(name, seed, cfg, build, model):
    env = job_env(name, seed, cfg)
    env["VERILATOR_MODEL"] = str(model)
    # Left set from the calling shell, it would end every run before its tests.
    env.pop("VERILATOR_BUILD_ONLY", None)
    args = cfg.get("args", "").split()
    rc, out, cpu, _ = run_measured(
        [str(RUNNER), str(build), cfg["toplevel"], cfg["module"], cfg["filelist"], *args],
        cwd=ROOT, env=env)
    return (rc, out), cpu


def verilate(cfg, folder):
    """Verilate the model of a toplevel and filelist into folder/obj."""
    env = dict(os.environ, VERILATOR_BUILD_ONLY="verilate")
    env.pop("VERILATOR_MODEL", None)
    rc, out, cpu, _ = run_measured(
        [str(RUNNER), str(folder), cfg["toplevel"], cfg["module"], cfg["filelist"]],
        cwd=ROOT, env=env)
    return (rc == 0, out), cpu


def make_model(folder, *targets):
    """Make targets of the Verilator makefile in folder/obj, one job."""
    rc, out, cpu, _ = run_measured(
        ["make", "-s", "--no-print-directory", "-j", "1", "-C", str(folder / "obj"),
         "-f", "Vtop.mk", *MAKE_SETTINGS, *targets])
    return (rc == 0, out), cpu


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


def meets_minimum(total):
    """Print the totals against the minimums and tell whether both hold."""
    ok = True
    for kind, minimum in MINIMUM.items():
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
    parser.add_argument("--pool", help="folder of job slots shared with other runners")
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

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
    models = {}
    runs = []
    # The first model verilated compiles the runtime objects, and the others
    # link its copy of each object whose compile command is the same as
    # theirs. That saves about 35 s of CPU time a model.
    runtime = {}

    def verilate_and_list(model):
        """Verilate a model, then read its objects and the compile commands
        of its runtime objects, outside the lock of the schedule."""
        (verilated, out), cpu = verilate(model.cfg, model.folder)
        if verilated:
            try:
                headers, sizes, runtime_objects = model_objects(model.folder)
                model.listing = (headers, sizes, {name: compile_command(model.folder, name)
                                                  for name in runtime_objects})
            except Exception as exc:  # noqa: BLE001
                out += f"FAIL: {exc}\n"
        return (verilated, out), cpu

    def expand_model(model):
        """The compile tasks of a verilated model, each one slot."""
        if model.listing is None:
            return []
        headers, sizes, commands = model.listing
        for name, command in commands.items():
            owner = runtime.get(name)
            if owner and command and owner[0] == command:
                model.shared.append((name, owner[1], owner[2]))
                model.link.after.append(owner[2])
                del sizes[name]
        total = sum(sizes.values())
        first = []
        if headers:
            first = [Task(lambda: make_model(model.folder, *headers), (1, 0, -total),
                          failed=BUILD_FAILED)]
        objects = {name: Task(lambda name=name: make_model(model.folder, name),
                              (1, 1, -total, -size, name), after=first, failed=BUILD_FAILED)
                   for name, size in sizes.items()}
        for name, command in commands.items():
            if command and name in objects and name not in runtime:
                # Every link waits for these, so they go ahead of the model's
                # own objects, and they need no precompiled header.
                objects[name].rank = (1, 0, 0, name)
                objects[name].after = []
                runtime[name] = (command, model.folder, objects[name])
        model.parts = first + list(objects.values())
        model.link.after.extend(model.parts)
        return model.parts

    def link(model):
        built, out = model.verilate.result
        failed = [task for task in model.parts + [task for _, _, task in model.shared]
                  if not task.result[0]]
        if not built or model.listing is None or failed:
            return (False, out + "".join(task.result[1] for task in failed)), 0.0
        for name, folder, _ in model.shared:
            share_object(folder / "obj" / name, model.folder / "obj")
        (built, more), cpu = make_model(model.folder)
        return (built and (model.folder / "obj" / "Vtop").is_file(), out + more), cpu

    def run(name, seed, cfg, model):
        if not model.link.result[0]:
            return (1, f"FAIL: model of {cfg['toplevel']} did not build, see {model.folder}"), 0.0
        return run_job(name, seed, cfg, run_dir(build_root, name, seed), model.folder / "obj")

    for position, key in enumerate(order):
        members = groups[key]
        model = types.SimpleNamespace(
            cfg=members[0][2], folder=build_root / "model" / (key[0] + "." + key[1].replace("/", "_")),
            listing=None, parts=[], shared=[])
        model.verilate = Task(lambda model=model: verilate_and_list(model), (0, position),
                              then=lambda _, model=model: expand_model(model), failed=BUILD_FAILED)
        model.link = Task(lambda model=model: link(model), (1, -1), after=[model.verilate],
                          failed=BUILD_FAILED)
        models[key] = model
        for index, (name, seed, cfg) in enumerate(members):
            task = Task(lambda name=name, seed=seed, cfg=cfg, model=model: run(name, seed, cfg, model),
                        (2, position, index), after=[model.link], failed=RUN_FAILED)
            task.key = (name, seed)
            task.group = key
            runs.append(task)
    tasks = [model.verilate for model in models.values()] + [model.link for model in models.values()]
    left = schedule(tasks + runs, max(1, args.jobs), JobPool(args.pool))
    if left:
        print(f"FAIL: {len(left)} build steps and runs never started")
        failures += 1

    # RESULTS IN SUITE ORDER
    total_cpu = 0.0
    for key, members in groups.items():
        model = models[key]
        built, out = model.link.result
        steps = [model.verilate, *model.parts, model.link]
        cpu = sum(step.cpu for step in steps)
        print(f"== model {key[0]} ({key[1]}): {'built' if built else 'FAILED'} "
              f"({sum(step.seconds for step in steps):.0f} s of build jobs, {cpu:.0f} s of CPU)")
        total_cpu += cpu
        if not built:
            for line in out.splitlines():
                print(f"   {line}")
        for task in (t for t in runs if t.group == key):
            name, seed = task.key
            rc, out = task.result
            total_cpu += task.cpu
            status = "ok" if rc == 0 else "FAILED"
            print(f"== {name} seed {seed}: {status} ({task.seconds:.0f} s, {task.cpu:.0f} s of CPU)")
            for line in out.splitlines():
                if line.startswith(("PASS", "FAIL", "KNOWN-FAIL")):
                    print(f"   {line}")
            if rc != 0:
                failures += 1
            dat = run_dir(build_root, name, seed) / "coverage.dat"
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
    clean = sum(1 for task in runs if task.result[0] == 0)
    print(f"suite {args.suite}: {clean} of {len(runs)} runs clean, "
          f"{len(skipped)} test directories not run under Verilator, {total_cpu:.0f} s of CPU "
          f"in builds and runs")
    if faults:
        failures += 1
    if not meets_minimum(total):
        failures += 1
    if report_points(dat_files, build_root / "cover_points.txt"):
        failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
