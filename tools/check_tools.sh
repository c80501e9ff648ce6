#!/usr/bin/env bash
# Fails on the first tool of the CI run that is not on PATH.
set -euo pipefail

for tool in verilator verilator_coverage slang make gcc g++ timeout python3 cocotb-config \
            sby yosys yices bitwuzla eqy poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
