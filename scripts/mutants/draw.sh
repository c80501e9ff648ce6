#!/usr/bin/env bash
# Draw mutant lines for one unit and append rows to the mutant table.
# usage: draw.sh UNIT TEST COUNT FILE... (TEST is a dv/tests directory name)
# Lines are drawn with shuf from a fixed seed, half from control lines and
# half from data lines, and each gets the first operator of the fixed list
# that applies to it.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
test=$2
count=$3
shift 3
table=dv/mutants/mutants.csv
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
python3 -c "import sys; sys.stdout.write(('veery-mutants-$unit' * 4096)[:65536])" >"$seed_file"
mkdir -p "$(dirname "$table")"

candidates=$(mktemp)
python3 scripts/mutants/candidates.py "$@" >"$candidates"

half=$(( (count + 1) / 2 ))
{
  grep '^control' "$candidates" | shuf --random-source="$seed_file" | head -n "$half"
  grep '^data' "$candidates" | shuf --random-source="$seed_file" | head -n $(( count - half ))
} | python3 scripts/mutants/append.py "$table" "$unit" "$test"
rm -f "$candidates"
