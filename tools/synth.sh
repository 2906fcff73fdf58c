#!/bin/bash
set -euo pipefail
usage="usage: $0 OUT_DIR TOP FILE_LIST --lib LIB --lef TECH_LEF --sdc SDC [--threads N]"
if [ $# -lt 3 ]; then
  echo "$usage" >&2
  exit 1
fi
out=$1
top=$2
list=$3
shift 3
lib=
lef=
sdc=
threads=1
while [ $# -gt 0 ]; do
  case $1 in
    --lib) lib=$2 ;;
    --lef) lef=$2 ;;
    --sdc) sdc=$2 ;;
    --threads) threads=$2 ;;
    *) echo "$usage" >&2; exit 1 ;;
  esac
  shift 2
done
if [ -z "$lib" ] || [ -z "$lef" ] || [ -z "$sdc" ]; then
  echo "$usage" >&2
  exit 1
fi
tools=$(dirname "$0")

# KEPT UNITS
source "$tools/kept_units.sh"
kept_units "$list"

# SYNTHESIS
# The reports of an earlier run must not stand in for those of this one.
mkdir -p "$out"
rm -f "$out"/{results,cells,estimate,worst_path,hold_loop,tap_path,report}.txt "$out/$top.v"
log=$out/synth.log
if ! gatesyn "$tools/synth.tcl" "$out" "$top" "$list" "$lib" "$lef" "$sdc" "$threads" \
  "${keep[@]}" >"$log" 2>&1; then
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
problems = []

def read(name):
    try:
        return open(f"{out}/{name}").read()
    except OSError:
        problems.append(f"{name} was not written")
        return ""

# Own cells of every module, without its kept children
own = {}
module = None
for line in read("cells.txt").splitlines():
    header = re.match(r"=== (.+?) ===", line)
    if header:
        module = None if header.group(1) == "design hierarchy" else header.group(1)
        if module:
            own[module] = 0
        continue
    cell = re.match(r"\s+(\d+)\s+[\d.]+\s+(\S+)\s*$", line)
    if module and cell and cell.group(2) != "cells":
        own[module] += int(cell.group(1))
if top not in own:
    problems.append("cells.txt has no count for the top")

# Instances of kept modules in the netlist
children = {name: [] for name in own}
module = None
for line in read(f"{top}.v").splitlines():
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
        instances.append((full, re.sub(r"(__\w+)?(\$\d+)?$", "", child), own[child]))
        walk(child, full)
if top in own:
    walk(top, "")

# Each row counts the unit's own cells, without the kept units inside it.
rows = [
    ("tap", "shk_tap", None, 400, "estimate"),
    ("auth", "shk_auth", None, 1600, "estimate"),
    ("cfg top and SIBs", "shk_cfg", None, 600, "estimate"),
    ("pipe", "shk_pipe", None, None, ""),
    ("node, 16 channels", "shk_node", None, 2500, "limit"),
    ("controller", "shk_mbc", None, 1500, "estimate"),
    ("collar, controller 0", "shk_col", 0, 600, "limit"),
    ("collar, controller 1", "shk_col", 1, 600, "limit"),
    ("collar, controller 2", "shk_col", 2, 600, "limit"),
    ("fault FIFO, fail log", "shk_bira", None, None, ""),
    ("engine", "shk_bira_engine", None, 6000, "estimate"),
    ("rep", "shk_rep", None, 2000, "estimate"),
    ("ist", "shk_ist", None, 4000, "estimate"),
    ("ist diagnosis writer", "shk_ist_diag", None, 300, "estimate"),
    ("regs", "shk_regs", None, 1200, "estimate"),
    ("lbist", "shk_lbist", None, 2500, "estimate"),
    ("lbist port muxes", "shk_lbist_mux", None, 150, "estimate"),
    ("fbm", "shk_fbm", None, 2000, "estimate"),
    ("sched", "shk_sched", None, 1000, "estimate"),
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
if top in own:
    lines.append(f"{'top, glue and buffers':<22} {1:>9} {own[top]:>9} {'-':>7}")
    lines += ["", f"whole block: {total(top)} cells"]

# TIMING
log = read("synth.log")
summary = re.findall(r"\[FLOW-040\] (.*)", log)
clock_met = bool(summary) and " is met" in summary[-1]
if not summary:
    problems.append("the log has no clock summary (FLOW-040)")
lines += summary[-1:]

# Paths of the layout estimate, up to four of each kind
estimate = read("estimate.txt")
period = re.search(r"period (\d+\.\d+)", estimate)
estimated = re.findall(r"^Path from (\S+) to (\S+): .*slack (-?\d+\.\d+)$", estimate, re.M)
if estimate and not (period and estimated):
    problems.append("estimate.txt gives no period or no path")

def checked(name):
    text = read(name)
    end = re.search(r"^Endpoint (\S+), slack (-?\d+\.\d+)$", text, re.M)
    start = re.search(r"^Startpoint (\S+),", text, re.M)
    if not end or not start:
        problems.append(f"{name} holds no timed path")
        return None
    return start.group(1), end.group(1), float(end.group(2))

def margin(slack):
    return f"{100 * slack / float(period.group(1)):.1f} % of the period" if period else ""

worst = checked("worst_path.txt")
hold = checked("hold_loop.txt")
tap = checked("tap_path.txt")
if hold and not (hold[0].startswith("i_mem_rdata") and hold[1].startswith("o_mem_ce")):
    problems.append("hold_loop.txt does not run from the read data to the enables")
    hold = None
hold_estimated = [path for path in estimated
                  if path[0].startswith("i_mem_rdata") and path[1].startswith("o_mem_ce")]

lines += ["", "Slow corner, layout estimate (as the clock summary above)"]
if estimated:
    start, end, slack = min(estimated, key=lambda path: float(path[2]))
    lines.append(f"  latest path   {float(slack):7.3f} ns  {margin(float(slack))}, {start} to {end}")
if hold_estimated:
    start, end, slack = min(hold_estimated, key=lambda path: float(path[2]))
    lines.append(f"  hold loop     {float(slack):7.3f} ns  {margin(float(slack))}, {start} to {end}")
else:
    lines.append("  hold loop     not among the latest paths from ports to ports")
lines += ["Slow corner, netlist timed with an ideal clock and wires by fan-out, before repair"]
if worst:
    lines.append(f"  worst path    {worst[2]:7.3f} ns  {margin(worst[2])}, {worst[0]} to {worst[1]}")
if hold:
    lines.append(f"  hold loop     {hold[2]:7.3f} ns  {margin(hold[2])}, {hold[0]} to {hold[1]}")
if tap:
    lines.append(f"  through TAP   {tap[2]:7.3f} ns  {margin(tap[2])}, {tap[0]} to {tap[1]}")

open(f"{out}/report.txt", "w").write("\n".join(lines) + "\n")
print("\n".join(lines))
for problem in problems:
    print(f"synth: {problem}")
if summary and not clock_met:
    print("synth: the clock is not met")
if over_limit:
    print("synth: a unit is over its cell limit")
sys.exit(0 if clock_met and not over_limit and not problems else 1)
PY
