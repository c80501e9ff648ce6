#!/usr/bin/env python3
"""Trace every output bit of each laid-out unit back to what drives it.

Yosys reads the RTL of the top, elaborates one unit, flattens it and writes
the netlist as JSON. Each output bit is followed back through buffers and
inverters. A bit driven by a register, a memory, a macro or a constant
passes. Any other driver fails the check unless the port is allowed on the
command line (unit.port).
"""
import argparse
import json
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
REGISTERS = {"$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
             "$aldffe", "$dffsr", "$dffsre", "$mem_v2", "$memrd_v2"}
PASS_THROUGH = {"$pos", "$buf", "$not"}


def netlist(unit, build):
    target = build / f"{unit}.json"
    script = (f"read_slang -DSYNTHESIS -I {ROOT / 'rtl/common'} -F {ROOT / 'rtl/vy_l1t.f'} --top {unit}; "
              f"hierarchy -top {unit}; proc; flatten; opt_clean; write_json {target}")
    env = dict(os.environ, TMPDIR="/tmp")
    proc = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True, env=env)
    if proc.returncode != 0 or not target.exists():
        raise RuntimeError(f"{unit}: yosys failed\n{proc.stdout[-2000:]}{proc.stderr[-2000:]}")
    return json.loads(target.read_text())["modules"][unit]


def driver_kinds(module):
    drivers = {}
    for name, cell in module["cells"].items():
        for pin, direction in cell.get("port_directions", {}).items():
            if direction == "output":
                for bit in cell["connections"][pin]:
                    drivers[bit] = (name, cell["type"])
    inputs = {bit for port in module["ports"].values() if port["direction"] == "input"
              for bit in port["bits"]}

    def kind(bit):
        while True:
            if isinstance(bit, str):
                return "constant"
            if bit in inputs:
                return "input"
            if bit not in drivers:
                return "undriven"
            name, cell_type = drivers[bit]
            if cell_type in REGISTERS:
                return "register"
            if not cell_type.startswith("$"):
                return "macro"
            if cell_type not in PASS_THROUGH:
                return cell_type
            cell = module["cells"][name]
            bit = cell["connections"]["A"][cell["connections"]["Y"].index(bit)]

    return kind


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/unit_outputs")
    parser.add_argument("--allow", nargs="*", default=[], help="unit.port driven by logic on purpose")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    failed = False
    for unit in args.units:
        module = netlist(unit, build)
        kind = driver_kinds(module)
        found = 0
        for port, info in module["ports"].items():
            if info["direction"] != "output":
                continue
            kinds = {kind(bit) for bit in info["bits"]} - {"register", "macro", "constant"}
            if not kinds:
                continue
            found += 1
            allowed = f"{unit}.{port}" in args.allow
            failed = failed or not allowed
            print(f"{unit}.{port}: driven by {', '.join(sorted(kinds))}"
                  f"{' (allowed)' if allowed else ''}")
        print(f"{unit}: {found} output ports not from a register, a macro or a constant")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
