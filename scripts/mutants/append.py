#!/usr/bin/env python3
"""Append drawn lines to the mutant table; rows already present are kept."""
import csv
import sys
from pathlib import Path

from operators import mutate

FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test"]


def main(table, unit, test):
    path = Path(table)
    rows = []
    if path.exists():
        with path.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    # Ids of rows that left the table are never given again.
    retired = path.with_name("retired.csv")
    old_ids = []
    if retired.exists():
        with retired.open() as handle:
            old_ids = [int(row["id"]) for row in csv.DictReader(handle)]
    next_id = max([int(row["id"]) for row in rows] + old_ids, default=0) + 1
    for entry in sys.stdin:
        kind, file, line = entry.rstrip("\n").split("\t")
        if (file, line) in taken:
            continue
        old = Path(file).read_text().splitlines()[int(line) - 1]
        operator, new = mutate(old)
        rows.append(dict(id=next_id, unit=unit, kind=kind, file=file, line=line,
                         operator=operator, old=old.strip(), new=new.strip(), test=test))
        taken.add((file, line))
        next_id += 1
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main(*sys.argv[1:4])
