#!/usr/bin/env python3
"""Fail unless a cocotb run executed tests and every one passed.

A test listed in the known-failures file may fail without failing the run.
A missing or empty results file, a skipped test, a missing log, a simulator
error exit or an assertion message in the log is a failure.
"""
import argparse
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ASSERT_PATTERN = re.compile(r"assertion \S+ failed|^ERROR: .*\.sv:\d+", re.MULTILINE)
INIT_PATTERN = re.compile(r"initial check \S+ failed")


def failure_seen(folder):
    """Whether the run in folder failed or errored a test, or logged a failed
    assertion or initial check."""
    results = Path(folder) / "results.xml"
    if results.is_file():
        try:
            root = ET.parse(results).getroot()
        except ET.ParseError:
            root = None
        if root is not None and any(case.find("failure") is not None or case.find("error") is not None
                                    for case in root.iter("testcase")):
            return True
    log = Path(folder) / "sim.log"
    text = log.read_text(errors="replace") if log.is_file() else ""
    return bool(ASSERT_PATTERN.search(text) or INIT_PATTERN.search(text))


def load_known(path):
    known = set()
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--sim-exit", type=int, default=0)
    parser.add_argument("--known", default=None)
    parser.add_argument("--modules", default="",
                        help="comma list of test modules, each of which must run a test")
    args = parser.parse_args()

    known = load_known(args.known)
    results = Path(args.results)
    if not results.exists():
        print(f"FAIL: no results file {results} (simulator exit {args.sim_exit})")
        print(f"see {args.log}")
        return 1

    try:
        root = ET.parse(results).getroot()
    except ET.ParseError as exc:
        print(f"FAIL: results file {results} not readable: {exc} (simulator exit {args.sim_exit})")
        print(f"see {args.log}")
        return 1
    passed, failed, known_failed, skipped = [], [], [], []
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if case.find("skipped") is not None:
            skipped.append(name)
        elif not bad:
            passed.append(name)
        elif name in known:
            known_failed.append(name)
        else:
            failed.append(name)

    log_found = Path(args.log).is_file()
    log_text = Path(args.log).read_text(errors="replace") if log_found else ""
    assert_hits = ASSERT_PATTERN.findall(log_text)

    for name in passed:
        print(f"PASS {name}")
    for name in known_failed:
        print(f"KNOWN-FAIL {name}")
    for name in failed:
        print(f"FAIL {name}")
    for name in skipped:
        print(f"FAIL {name} (skipped, so not run)")

    ok = True
    if not passed and not known_failed and not failed:
        print("FAIL: no test executed")
        ok = False
    ran = {case.get("classname") for case in root.iter("testcase")}
    for module in filter(None, (m.strip() for m in args.modules.split(","))):
        if module not in ran:
            print(f"FAIL: module {module} ran no test")
            ok = False
    if failed or skipped:
        ok = False
    if not log_found:
        print(f"FAIL: no simulator log {args.log}")
        ok = False
    if assert_hits:
        print(f"FAIL: {len(assert_hits)} assertion message(s) in {args.log}, first: {assert_hits[0]}")
        ok = False
    if args.sim_exit != 0:
        print(f"FAIL: simulator exit code {args.sim_exit}, see {args.log}")
        ok = False
    print(f"{len(passed)} passed, {len(failed) + len(known_failed) + len(skipped)} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
