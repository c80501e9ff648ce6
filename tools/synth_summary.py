#!/usr/bin/env python3
"""Worst setup slack (slow corner, gatesyn) and worst hold slack (fast corner,
laypnr) per top-level instance of the synthesized netlist.

usage: synth_summary.py OUT_DIR
Reads results.rpt and endpoints.rpt of gatesyn, and hold_wns.rpt,
hold_tns.rpt and hold_endpoints.rpt of laypnr. A missing report, or a report
without one endpoint line, fails.
"""
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?)")
HOLD_ENDPOINT = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)")
HOLD_WNS = re.compile(r"^worst hold slack (-?\d+(?:\.\d+)?)$", re.M)
HOLD_TNS = re.compile(r"^tns min (-?\d+(?:\.\d+)?)$", re.M)


def instance(name):
    return re.split(r"[.\[/]", name, maxsplit=1)[0]


def tally(pairs):
    worst, count, failing = {}, {}, {}
    for name, slack in pairs:
        unit = instance(name)
        worst[unit] = min(worst.get(unit, slack), slack)
        count[unit] = count.get(unit, 0) + 1
        failing[unit] = failing.get(unit, 0) + (slack < 0)
    return worst, count, failing


def main(out):
    out = Path(out)
    results = (out / "results.rpt").read_text()

    setup = []
    for line in (out / "endpoints.rpt").read_text().splitlines():
        match = ENDPOINT.match(line)
        if match:
            setup.append((match.group(1), float(match.group(2))))
    if not setup:
        raise SystemExit("FAIL: no endpoint line in endpoints.rpt")

    hold = []
    for line in (out / "hold_endpoints.rpt").read_text().splitlines():
        match = HOLD_ENDPOINT.match(line)
        if match:
            hold.append((match.group(1), float(match.group(4))))
    if not hold:
        raise SystemExit("FAIL: no endpoint line in hold_endpoints.rpt")
    wns = HOLD_WNS.search((out / "hold_wns.rpt").read_text())
    tns = HOLD_TNS.search((out / "hold_tns.rpt").read_text())
    if not wns or not tns:
        raise SystemExit("FAIL: no worst or total hold slack in hold_wns.rpt or hold_tns.rpt")

    print("\n".join(l for l in results.splitlines() if not l.startswith("#")))
    print(f"worst hold slack, fast corner, ideal clocks: {float(wns.group(1)):.1f} ps")
    print(f"total negative hold slack, fast corner, ideal clocks: {float(tns.group(1)):.1f} ps")
    print()

    worst, count, failing = tally(setup)
    hold_worst, hold_count, hold_failing = tally(hold)
    print(f"{'instance':<20} {'setup WC (ps)':>14} {'endpoints':>10} {'failing':>8}"
          f" {'hold BC (ps)':>13} {'endpoints':>10} {'failing':>8}")
    for unit in sorted(set(worst) | set(hold_worst), key=lambda u: worst.get(u, 1e9)):
        setup_text = (f"{worst[unit]:>14.1f} {count[unit]:>10} {failing[unit]:>8}"
                      if unit in worst else f"{'-':>14} {'-':>10} {'-':>8}")
        hold_text = (f"{hold_worst[unit]:>13.1f} {hold_count[unit]:>10} {hold_failing[unit]:>8}"
                     if unit in hold_worst else f"{'-':>13} {'-':>10} {'-':>8}")
        print(f"{unit:<20} {setup_text} {hold_text}")


if __name__ == "__main__":
    main(sys.argv[1])
