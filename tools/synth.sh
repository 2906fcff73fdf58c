#!/bin/bash
set -euo pipefail
if [ $# -lt 3 ]; then
  echo "usage: $0 OUT_DIR TOP FILE_LIST [synthesis options]" >&2
  exit 1
fi
out=$1
top=$2
list=$3
shift 3

# KEPT UNITS
# Each unit that the design instantiates is kept as its own module, so that its
# cells can be counted. A unit that is not instantiated yet is reported as not built.
units="tap cfg pipe node mbc col bira rep ist regs"
list_dir=$(dirname "$list")
files=$(grep -vE '^\s*(#|//|$)' "$list" | sed "s|^|$list_dir/|")
keep=()
for unit in $units; do
  if grep -qE "^\s*shk_${unit}(\s|#|$)" $files; then
    keep+=(--keep "shk_$unit")
  fi
done

# SYNTHESIS
log=$out/synth.log
if ! gatesyn --top "$top" "$@" "${keep[@]}" --stat "$out/cells.txt" -o "$out/$top.v" \
  -F "$list" >"$log" 2>&1; then
  cat "$log"
  echo "synth: FAILED (log in $log)"
  exit 1
fi

# Constraint lines that synthesis could not apply are only warnings, so refuse them here.
if grep -E 'SDC-[0-9]+' "$log"; then
  echo "synth: the constraints were not read cleanly (log in $log)"
  exit 1
fi

# REPORT
python3 - "$out" "$top" <<'PY'
import re
import sys

out, top = sys.argv[1], sys.argv[2]

# Own cells of every module, without its kept children
own = {}
module = None
for line in open(f"{out}/cells.txt"):
    header = re.match(r"=== (.+?) ===", line)
    if header:
        module = None if header.group(1) == "design hierarchy" else header.group(1)
        if module:
            own[module] = 0
        continue
    cell = re.match(r"\s+(\d+)\s+[\d.]+\s+(\S+)\s*$", line)
    if module and cell and cell.group(2) != "cells":
        own[module] += int(cell.group(1))

# Instances of kept modules in the netlist
children = {name: [] for name in own}
module = None
for line in open(f"{out}/{top}.v"):
    start = re.match(r"module (\S+?)\s*\(", line)
    if start:
        module = start.group(1)
        continue
    instance = re.match(r"\s+(\S+)\s+\\?(\S+)\s*\($", line)
    if module in children and instance and instance.group(1) in own:
        children[module].append((instance.group(2), instance.group(1)))

def total(name):
    return own[name] + sum(total(child) for _, child in children[name])

instances = []
def walk(name, path):
    for instance, child in children[name]:
        full = f"{path}.{instance}" if path else instance
        instances.append((full, re.sub(r"(__\w+)?(\$\d+)?$", "", child), total(child)))
        walk(child, full)
walk(top, "")

rows = [
    ("tap", "shk_tap", None, 400, "estimate"),
    ("cfg top and SIBs", "shk_cfg", None, 600, "estimate"),
    ("pipe", "shk_pipe", None, None, ""),
    ("node, 16 channels", "shk_node", None, 2500, "limit"),
    ("controller", "shk_mbc", None, 1500, "estimate"),
    ("collar, controller 0", "shk_col", 0, 600, "limit"),
    ("collar, controller 1", "shk_col", 1, 600, "limit"),
    ("collar, controller 2", "shk_col", 2, 600, "limit"),
    ("engine", "shk_bira", None, 6000, "estimate"),
    ("rep", "shk_rep", None, 2000, "estimate"),
    ("ist", "shk_ist", None, 4000, "estimate"),
    ("regs", "shk_regs", None, 1200, "estimate"),
]
over_limit = False
lines = [f"{'unit':<22} {'instances':>9} {'largest':>9} {'target':>7}  result"]
for label, name, ctrl, target, kind in rows:
    found = [cells for path, base, cells in instances
             if base == name and (ctrl is None or path.startswith(f"g_ctrl[{ctrl}]."))]
    if not found:
        lines.append(f"{label:<22} {'-':>9} {'not built':>9} {target or '-':>7}")
        continue
    largest = max(found)
    if target is None:
        result = ""
    elif largest <= target:
        result = "within " + kind
    else:
        result = "OVER " + kind
        over_limit |= kind == "limit"
    lines.append(f"{label:<22} {len(found):>9} {largest:>9} {target or '-':>7}  {result}")

log = open(f"{out}/synth.log").read()
summary = re.findall(r"\[FLOW-040\] (.*)", log)
lines += ["", f"whole block: {total(top)} cells"] + summary
open(f"{out}/report.txt", "w").write("\n".join(lines) + "\n")
print("\n".join(lines))
clock_met = bool(summary) and " is met" in summary[-1]
if not clock_met:
    print("synth: the clock is not met")
if over_limit:
    print("synth: a unit is over its cell limit")
sys.exit(0 if clock_met and not over_limit else 1)
PY
