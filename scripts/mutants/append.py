#!/usr/bin/env python3
"""Append drawn lines to the mutant table; rows already present are kept.

usage: append.py TABLE UNIT TEST CONTROL_COUNT DATA_COUNT < shuffled candidates

The candidates come in their drawn order. The first CONTROL_COUNT control
lines and DATA_COUNT data lines that are not in the table yet are added. A
line counts as taken when a row names its file and its text, wherever the
line has moved since, or when a retired row of the unit had its text.
"""
import csv
import sys
from pathlib import Path

from operators import mutate

FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]


def main(table, unit, test, control_count, data_count):
    path = Path(table)
    rows = []
    if path.exists():
        with path.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["old"]) for row in rows}
    # Ids of rows that left the table are never given again.
    retired = path.with_name("retired.csv")
    old_rows = []
    if retired.exists():
        with retired.open() as handle:
            old_rows = list(csv.DictReader(handle))
    retired_text = {row["old"] for row in old_rows if row["unit"] == unit}
    next_id = max([int(row["id"]) for row in rows + old_rows], default=0) + 1
    wanted = {"control": int(control_count), "data": int(data_count)}
    for entry in sys.stdin:
        kind, file, line = entry.rstrip("\n").split("\t")
        if wanted[kind] == 0:
            continue
        old = Path(file).read_text().splitlines()[int(line) - 1]
        if (file, old.strip()) in taken or old.strip() in retired_text:
            continue
        operator, new = mutate(old)
        rows.append(dict(id=next_id, unit=unit, kind=kind, file=file, line=line,
                         operator=operator, old=old.strip(), new=new.strip(), test=test))
        taken.add((file, old.strip()))
        wanted[kind] -= 1
        next_id += 1
    if any(wanted.values()):
        sys.exit(f"not enough candidate lines left: {wanted}")
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main(*sys.argv[1:6])
