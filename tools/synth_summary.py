#!/usr/bin/env python3
"""Worst setup slack per top-level instance from gatesyn's endpoint report.

usage: synth_summary.py OUT_DIR   (reads results.rpt and endpoints.rpt there)
A missing report or a report without one endpoint line fails.
"""
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?)")


def main(out):
    out = Path(out)
    results = (out / "results.rpt").read_text()
    worst, count, failing = {}, {}, {}
    for line in (out / "endpoints.rpt").read_text().splitlines():
        match = ENDPOINT.match(line)
        if not match:
            continue
        unit = re.split(r"[.\[]", match.group(1), maxsplit=1)[0]
        slack = float(match.group(2))
        worst[unit] = min(worst.get(unit, slack), slack)
        count[unit] = count.get(unit, 0) + 1
        failing[unit] = failing.get(unit, 0) + (slack < 0)
    if not worst:
        raise SystemExit("FAIL: no endpoint line in endpoints.rpt")
    print("\n".join(l for l in results.splitlines() if not l.startswith("#")))
    print()
    print(f"{'instance':<20} {'worst slack (ps)':>17} {'endpoints':>10} {'failing':>8}")
    for unit in sorted(worst, key=worst.get):
        print(f"{unit:<20} {worst[unit]:>17.1f} {count[unit]:>10} {failing[unit]:>8}")


if __name__ == "__main__":
    main(sys.argv[1])
