#!/bin/bash
set -euo pipefail

missing=0
for tool in verilator slang poppy gatesyn eqcheck sby yosys yosys-abc; do
  if ! command -v "$tool" >/dev/null; then
    echo "check: $tool is not on PATH" >&2
    missing=1
  fi
done
exit "$missing"
