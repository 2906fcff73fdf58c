#!/bin/bash
set -euo pipefail

missing=0
for tool in verilator verilator_coverage slang poppy gatesyn eqcheck sby yosys yosys-abc bitwuzla yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "check: $tool is not on PATH" >&2
    missing=1
  fi
done
exit "$missing"
