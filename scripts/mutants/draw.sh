#!/usr/bin/env bash
# Draw mutant lines for one unit and append rows to the mutant table.
# usage: draw.sh UNIT TEST COUNT FILE... (TEST is a dv/tests directory name,
# COUNT a number of rows or CONTROL:DATA)
# Lines are drawn with shuf from a fixed seed, half from control lines and
# half from data lines, and each gets the first operator of the fixed list
# that applies to it. COUNT rows are added, none on a line already drawn.
# With MUTANT_SINCE set to a revision, only lines changed since it are drawn.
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

# The whole shuffled lists go to the table script, which skips lines that
# are in the table already and stops when each half is full.
# COUNT may also be given as CONTROL:DATA, for a draw that replaces retired
# rows of one kind.
if [[ $count == *:* ]]; then
  half=${count%%:*}
  count=$(( half + ${count##*:} ))
else
  half=$(( (count + 1) / 2 ))
fi
{
  grep '^control' "$candidates" | shuf --random-source="$seed_file" || true
  grep '^data' "$candidates" | shuf --random-source="$seed_file" || true
} | python3 scripts/mutants/append.py "$table" "$unit" "$test" "$half" $(( count - half ))
rm -f "$candidates"
