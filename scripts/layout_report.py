#!/usr/bin/env python3
"""Table of the layout figures of each unit, from its layout summary.

usage: layout_report.py PNR_DIR UNIT..

Each unit's PNR_DIR/UNIT/DONE must hold every figure below. A missing file or
figure, or a line that does not parse, fails the run, and so does a figure
past its target: setup slack at WC or hold slack at BC below zero, a router
DRC violation or an unrouted net.
"""
import re
import sys
from pathlib import Path

FIELDS = {
    "setup_slack WC": float,
    "setup_slack BC": float,
    "hold_slack WC": float,
    "hold_slack BC": float,
    "drc_violations": int,
    "signal_nets": int,
    "unrouted_nets": int,
    "cells": int,
    "macros": int,
    "cell_area_um2": float,
    "die_area_um2": float,
    "synthesis_s": int,
    "layout_s": int,
}
LINE = re.compile(r"^(setup_slack \w+|hold_slack \w+|[a-z_0-9]+) (-?\d+(?:\.\d+)?)$")


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("unit "):
            continue
        match = LINE.match(line.strip())
        if not match:
            raise ValueError(f"unparsed line in {path}: {line!r}")
        key = match.group(1)
        if key in FIELDS:
            figures[key] = FIELDS[key](match.group(2))
    missing = [key for key in FIELDS if key not in figures]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    return figures


def main(argv):
    if len(argv) < 3:
        raise SystemExit(__doc__)
    pnr = Path(argv[1])
    errors, misses, rows = [], [], []
    for unit in argv[2:]:
        path = pnr / unit / "DONE"
        if not path.is_file():
            errors.append(f"{unit}: no {path}")
            continue
        try:
            figures = read_summary(path)
        except ValueError as error:
            errors.append(f"{unit}: {error}")
            continue
        rows.append((unit, figures))
        if figures["setup_slack WC"] < 0:
            misses.append(f"{unit}: setup slack at WC {figures['setup_slack WC']} ps")
        if figures["hold_slack BC"] < 0:
            misses.append(f"{unit}: hold slack at BC {figures['hold_slack BC']} ps")
        if figures["drc_violations"]:
            misses.append(f"{unit}: {figures['drc_violations']} router DRC violations")
        if figures["unrouted_nets"]:
            misses.append(f"{unit}: {figures['unrouted_nets']} unrouted nets")

    header = (f"{'unit':<16} {'cells':>8} {'macros':>6} {'area um2':>10} {'setup WC':>9} "
              f"{'setup BC':>9} {'hold WC':>8} {'hold BC':>8} {'DRC':>5} {'unrouted':>8} "
              f"{'synth s':>7} {'layout s':>8}")
    print(header)
    for unit, f in rows:
        print(f"{unit:<16} {f['cells']:>8} {f['macros']:>6} {f['cell_area_um2']:>10.1f} "
              f"{f['setup_slack WC']:>9.1f} {f['setup_slack BC']:>9.1f} {f['hold_slack WC']:>8.1f} "
              f"{f['hold_slack BC']:>8.1f} {f['drc_violations']:>5} {f['unrouted_nets']:>8} "
              f"{f['synthesis_s']:>7} {f['layout_s']:>8}")
    for line in errors:
        print(f"FAIL: {line}")
    for line in misses:
        print(f"MISS: {line}")
    return 1 if errors or misses else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
