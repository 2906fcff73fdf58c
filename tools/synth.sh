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
rm -f "$out"/{results,cells,estimate,worst_path,latch_path,latch_loop,reset_path,hold_loop,read_path,enable_path,tap_path,report}.txt "$out/$top.v"
log=$out/synth.log
if ! timeout "${SYNTH_TIMEOUT:-1800}" gatesyn "$tools/synth.tcl" "$out" "$top" "$list" "$lib" "$lef" "$sdc" "$threads" \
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
python3 - "$out" "$top" "$lib" "$sdc" <<'PY'
import os
import re
import sys

out, top, lib, sdc = sys.argv[1:5]
problems = []

def read_path(path):
    try:
        return open(path).read()
    except OSError:
        problems.append(f"{path} cannot be read")
        return ""

def read(name):
    try:
        return open(f"{out}/{name}").read()
    except OSError:
        problems.append(f"{name} was not written")
        return ""

# Largest engine and whole block of release 1.4, in cells and um2
RELEASE_ENGINE = (7154, 150096.7)
RELEASE_BLOCK = (71713, 1333161.4)

# Own cells and area of every module, without its kept children
own = {}
stated = {}
module_area = {}
module = None
for line in read("cells.txt").splitlines():
    header = re.match(r"=== (.+?) ===", line)
    if header:
        module = None if header.group(1) == "design hierarchy" else header.group(1)
        if module:
            own[module] = 0
        continue
    area = re.match(r"\s+Chip area for module '\\?(\S+)': ([\d.]+)", line)
    if area:
        module_area[area.group(1)] = float(area.group(2))
        continue
    cell = re.match(r"\s+(\d+)\s+[\d.]+\s+(\S+)\s*$", line)
    if module and cell and cell.group(2) == "cells":
        stated[module] = int(cell.group(1))
    elif module and cell:
        own[module] += int(cell.group(1))
if top not in own:
    problems.append("cells.txt has no count for the top")
for module, count in own.items():
    if stated.get(module) != count:
        problems.append(f"cells.txt: the cells of {module} add up to {count}, not to its total")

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
        instances.append((full, re.sub(r"(__\w+)?(\$\d+)?$", "", child), own[child], child))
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
    found = [cells for path, base, cells, _ in instances
             if base == name and (ctrl is None or path.startswith(f"g_ctrl[{ctrl}]."))]
    if not found:
        lines.append(f"{label:<22} {'-':>9} {'not built':>9} {target or '-':>7}")
        if kind == "limit":
            problems.append(f"no {label} was found, so its cell limit is not checked")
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

# CLOCK GATES
# Cell functions of the library, for the reset check below. Outputs of registers and
# latches have no function of their inputs and read as unknown.
functions = {}
library = read_path(lib)
for cell in re.finditer(r"\n\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", library):
    end = library.find("\n  cell", cell.end())
    body = library[cell.end():end if end > 0 else len(library)]
    sequential = re.search(r"\b(ff|latch|statetable)\s*\(", body) is not None
    pins = {}
    for pin in re.finditer(r"pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{(.*?)\n\s{4}\}", body, re.S):
        function = re.search(r"\bfunction\s*:\s*\"([^\"]*)\"", pin.group(2))
        if function and "direction : \"output\"" in pin.group(2):
            pins[pin.group(1)] = None if sequential else function.group(1)
    functions[cell.group(1)] = pins

def evaluate(expression, value):
    # Three-valued: 0, 1 and None for unknown.
    tokens = re.findall(r"\w+|[()!*&+|^']", expression)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def primary():
        token = take()
        if token == "!":
            result = primary()
            return None if result is None else 1 - result
        if token == "(":
            result = disjunction()
            take()
        elif token in ("0", "1"):
            result = int(token)
        else:
            result = value(token)
        while peek() == "'":
            take()
            result = None if result is None else 1 - result
        return result

    def product():
        result = primary()
        while peek() in ("*", "&", "^") or (peek() not in (None, ")", "+", "|")):
            operator = take() if peek() in ("*", "&", "^") else "*"
            right = primary()
            if operator == "^":
                result = None if None in (result, right) else result ^ right
            elif result == 0 or right == 0:
                result = 0
            else:
                result = None if None in (result, right) else 1
        return result

    def disjunction():
        result = product()
        while peek() in ("+", "|"):
            take()
            right = product()
            if result == 1 or right == 1:
                result = 1
            else:
                result = None if None in (result, right) else 0
        return result

    return disjunction()

# Cells of every module of the netlist
modules = {}
module = None
cell = None
for line in read(f"{top}.v").splitlines():
    start = re.match(r"module (\S+?)\s*\(", line)
    if start:
        module = modules.setdefault(start.group(1), [])
        continue
    instance = re.match(r"\s+(\S+)\s+(\\\S+|\S+)\s*\($", line)
    if module is not None and instance:
        cell = (instance.group(1), instance.group(2).lstrip("\\"), {})
        module.append(cell)
        continue
    pin = re.match(r"\s+\.(\w+)\((.*)\),?$", line)
    if cell and pin:
        cell[2][pin.group(1)] = pin.group(2).strip()

gate_cell = "sg13g2_lgcp_1"
# The clock-gate wrapper names its gate cell u_cell, and synthesis names its own gates
# clockgate.
wrapper_gate = re.compile(r"(^|\.)u_cell$")

def is_register(kind):
    return kind.startswith("sg13g2_df")

# A gated clock may open only the latches that are open while GATE is high.
def is_latch(kind):
    return kind.startswith("sg13g2_dl") and not kind.startswith("sg13g2_dlygate")

FIGURES = ("gates", "wrapper_gates", "gated", "registers", "latches", "gated_latches",
           "most", "most_wrapper", "reset_gated", "reset_any")
gating = {}
latch_cells = {}
for name, cells in modules.items():
    drivers = {}
    for kind, instance, pins in cells:
        for pin, function in functions.get(kind, {}).items():
            if pin in pins:
                drivers[pins[pin]] = (kind, pins, function)
    gates = {pins.get("GCLK"): (instance, pins.get("GATE")) for kind, instance, pins in cells
             if kind == gate_cell}
    registers = [(instance, pins) for kind, instance, pins in cells
                 if is_register(kind) and "CLK" in pins]
    latches = [(instance, pins) for kind, instance, pins in cells if is_latch(kind)]
    for kind, _, _ in cells:
        if is_latch(kind):
            latch_cells[kind] = latch_cells.get(kind, 0) + 1
    behind = {clock: [] for clock in gates}
    latches_behind = {clock: [] for clock in gates}
    for instance, pins in registers:
        if pins["CLK"] in behind:
            behind[pins["CLK"]].append((instance, pins))
    for instance, pins in latches:
        if pins.get("GATE") in latches_behind:
            latches_behind[pins["GATE"]].append((instance, pins))

    # A gated clock may reach register clocks and the enables of latches that open while
    # it is high, and nothing else.
    for kind, instance, pins in cells:
        for pin, net in pins.items():
            if (is_register(kind) and pin == "CLK") or (is_latch(kind) and pin == "GATE"):
                continue
            if kind == gate_cell and pin == "GCLK":
                continue
            for clock in set(re.findall(r"[^\s{},]+", net)) & gates.keys():
                problems.append(f"{name}: the gated clock of {gates[clock][0]} reaches "
                                f"{instance}.{pin}, which is neither a register clock nor "
                                f"a latch enable")
    for clock, (instance, _) in gates.items():
        if not behind[clock] and not latches_behind[clock]:
            problems.append(f"{name}: clock gate {instance} drives no register and no latch")
        if behind[clock] and latches_behind[clock]:
            problems.append(f"{name}: clock gate {instance} drives both registers and latches")

    # Reset check: with i_rst_n low and every other input and register unknown, a register
    # whose data is then known has a reset, and its gate must be open. Latches have no reset
    # and are left out.
    known = {}

    def value(net):
        if net in known:
            return known[net]
        known[net] = None
        if net == "i_rst_n":
            result = 0
        elif net in drivers:
            kind, pins, function = drivers[net]
            result = None if function is None else evaluate(function, lambda pin: value(pins.get(pin)))
        else:
            result = None
        known[net] = result
        return result

    sys.setrecursionlimit(100000)
    reset_gated = 0
    for clock, (instance, enable) in gates.items():
        reset = [register for register, pins in behind[clock] if value(pins.get("D")) is not None]
        if reset and value(enable) != 1:
            problems.append(f"{name}: clock gate {instance} is not open in reset, so "
                            f"{reset[0]} and {len(reset) - 1} more registers miss their reset")
        reset_gated += len(reset)
    reset_any = sum(1 for _, pins in registers if value(pins.get("D")) is not None)
    wrapper = [clock for clock, (instance, _) in gates.items() if wrapper_gate.search(instance)]
    synthesis = [clock for clock in gates if clock not in wrapper]
    gating[name] = {
        "gates": len(gates),
        "wrapper_gates": len(wrapper),
        "gated": sum(len(v) for v in behind.values()),
        "registers": len(registers),
        "latches": len(latches),
        "gated_latches": sum(len(v) for v in latches_behind.values()),
        "most": max([len(behind[clock]) + len(latches_behind[clock]) for clock in synthesis],
                    default=0),
        "most_wrapper": max([len(behind[clock]) + len(latches_behind[clock]) for clock in wrapper],
                            default=0),
        "reset_gated": reset_gated,
        "reset_any": reset_any,
    }

def gating_total(name):
    total = dict(gating.get(name, dict.fromkeys(FIGURES, 0)))
    for _, child in children.get(name, []):
        below = gating_total(child)
        for figure in FIGURES:
            if figure.startswith("most"):
                total[figure] = max(total[figure], below[figure])
            else:
                total[figure] += below[figure]
    return total

def area_of(name):
    return module_area.get(name, 0.0) + sum(area_of(child) for _, child in children.get(name, []))

if top in own and top not in gating:
    problems.append(f"{top}.v has no module {top}")
if top in own and top in gating:
    lines += ["", f"Clock gates ({gate_cell}) and latches, the largest instance of each unit",
              f"{'unit':<22} {'gates':>6} {'gated':>6} {'registers':>9} {'latches':>8} {'most':>5}"]

    def gate_line(label, figures):
        return (f"{label:<22} {figures['gates']:>6} {figures['gated']:>6} {figures['registers']:>9}"
                f" {figures['latches']:>8} {max(figures['most'], figures['most_wrapper']):>5}")

    for label, name, ctrl, target, kind in rows:
        found = [(cells, child) for path, base, cells, child in instances
                 if base == name and (ctrl is None or path.startswith(f"g_ctrl[{ctrl}]."))]
        if found:
            lines.append(gate_line(label, gating[max(found)[1]]))
    lines.append(gate_line("top, glue and buffers", gating[top]))
    total_gating = gating_total(top)
    cells_named = ", ".join(f"{count} {kind}" for kind, count in sorted(latch_cells.items()))
    lines += ["", f"whole block: {total_gating['gates']} clock gates, {total_gating['gated']} of "
              f"{total_gating['registers']} registers behind them, at most {total_gating['most']} "
              f"behind one gate of synthesis",
              f"clock-gate wrappers: {total_gating['wrapper_gates']} gates in front of "
              f"{total_gating['gated_latches']} of {total_gating['latches']} latches, at most "
              f"{total_gating['most_wrapper']} behind one gate",
              f"latch cells: {cells_named or 'none'}",
              f"registers with a synchronous reset: {total_gating['reset_any']}, of which "
              f"{total_gating['reset_gated']} behind a gate that the reset opens"]
    if total_gating["gates"] == 0:
        problems.append("the netlist holds no clock gate")
    if total_gating["reset_any"] == 0:
        problems.append("the reset check found no register that i_rst_n resets")

    # Against release 1.4
    lines += ["", "Against release 1.4"]
    engines = [(cells, child) for path, base, cells, child in instances if base == "shk_bira_engine"]
    if engines:
        cells, child = max(engines)
        lines.append(f"  engine, largest   {cells} cells, {area_of(child):.1f} um2 "
                     f"(release 1.4: {RELEASE_ENGINE[0]} cells, {RELEASE_ENGINE[1]:.1f} um2)")
    else:
        lines.append("  engine, largest   not built")
    lines.append(f"  whole block       {total(top)} cells, {area_of(top):.1f} um2 "
                 f"(release 1.4: {RELEASE_BLOCK[0]} cells, {RELEASE_BLOCK[1]:.1f} um2)")

# TIMING
log = read("synth.log")
summary = re.findall(r"\[FLOW-040\] (.*)", log)
clock_met = bool(summary) and " is met" in summary[-1]
if not summary:
    problems.append("the log has no clock summary (FLOW-040)")
else:
    # The summary must name the period of the SDC that this build was given.
    given = re.search(r"^set clk_period ([\d.]+)", read_path(sdc), re.M)
    named = re.search(r"the clock of ([\d.]+) ns", summary[-1])
    if not (given and named and abs(float(named.group(1)) - float(given.group(1))) < 0.006):
        problems.append("the clock summary does not name the SDC's period")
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
latch_in = checked("latch_path.txt")
# The path from a latch to a register is the array's read, timed with what the latch
# borrowed. Latches behind clock gates have one.
gated_latches = top in gating and gating_total(top)["gated_latches"] > 0
latch_out = checked("latch_loop.txt") if gated_latches else None
borrowed = re.search(r"^\s+(-?\d+\.\d+)\s+\S+\s+latency and borrowed time$", read("latch_loop.txt"), re.M)
read_path = checked("read_path.txt")
enable_path = checked("enable_path.txt")
hold_text = read("hold_loop.txt").strip()
if hold_text != "no path is found":
    problems.append("hold_loop.txt: a path runs from the read data to the enables, or the report is unreadable")
tap = checked("tap_path.txt")
reset = checked("reset_path.txt")
if worst and worst[0].startswith("i_rst_n"):
    problems.append("worst_path.txt starts at the reset")
if reset and not reset[0].startswith("i_rst_n"):
    problems.append("reset_path.txt does not start at the reset")
    reset = None
if read_path and not read_path[0].startswith("i_mem_rdata"):
    problems.append("read_path.txt does not start at the read data")
    read_path = None
if enable_path and not re.match(r"o_mem_(ce|we)", enable_path[1]):
    problems.append("enable_path.txt does not end at an enable")
    enable_path = None
read_estimated = [path for path in estimated if path[0].startswith("i_mem_rdata")]

lines += ["", "Slow corner, layout estimate (as the clock summary above)"]
if estimated:
    start, end, slack = min(estimated, key=lambda path: float(path[2]))
    lines.append(f"  latest path   {float(slack):7.3f} ns  {margin(float(slack))}, {start} to {end}")
if read_estimated:
    start, end, slack = min(read_estimated, key=lambda path: float(path[2]))
    lines.append(f"  read data     {float(slack):7.3f} ns  {margin(float(slack))}, {start} to {end}")
else:
    lines.append("  read data     not among the latest paths of the estimate")
lines += ["Slow corner, netlist timed with an ideal clock and wires by fan-out, before repair"]
if worst:
    lines.append(f"  worst path    {worst[2]:7.3f} ns  {margin(worst[2])}, {worst[0]} to {worst[1]}")
if read_path:
    lines.append(f"  read data     {read_path[2]:7.3f} ns  {margin(read_path[2])}, {read_path[0]} to {read_path[1]}")
if enable_path:
    lines.append(f"  enables       {enable_path[2]:7.3f} ns  {margin(enable_path[2])}, {enable_path[0]} to {enable_path[1]}")
if hold_text == "no path is found":
    lines.append("  read data to enables: no path")
if tap:
    lines.append(f"  through TAP   {tap[2]:7.3f} ns  {margin(tap[2])}, {tap[0]} to {tap[1]}")
if latch_in:
    lines.append(f"  into a latch  {latch_in[2]:7.3f} ns  {margin(latch_in[2])}, {latch_in[0]} to {latch_in[1]}"
                 " (zero where the latch borrows)")
if latch_out:
    start_time = (f"{float(borrowed.group(1)):.3f} ns of latency and borrowed time at the start"
                  if borrowed else "no borrowed time at the start")
    lines.append(f"  latch to register {latch_out[2]:7.3f} ns  {margin(latch_out[2])}, {latch_out[0]} to "
                 f"{latch_out[1]}, {start_time}")
if reset:
    lines.append(f"  reset, no tree {reset[2]:6.3f} ns  {margin(reset[2])}, {reset[0]} to {reset[1]}")

open(f"{out}/report.txt", "w").write("\n".join(lines) + "\n")
print("\n".join(lines))
for problem in problems:
    print(f"synth: {problem}")
if summary and not clock_met:
    print("synth: the clock is not met")
if over_limit:
    print("synth: a unit is over its cell limit")
# Every path but the reset's must meet the clock before repair, so that the layout's
# upsizing is not what holds the structure together. The margin build at 90 % of the
# period checks its clock summary only (SYNTH_LATE_CHECK=0).
late = any(path is not None and path[2] < 0 for path in (worst, latch_in, latch_out, read_path, enable_path))
late = late and os.environ.get("SYNTH_LATE_CHECK", "1") != "0"
if late:
    print("synth: a path misses the clock before repair")
sys.exit(0 if clock_met and not over_limit and not late and not problems else 1)
PY
