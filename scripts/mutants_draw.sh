#!/bin/bash
set -euo pipefail
usage() {
  echo "usage: $0 UNIT[,UNIT...] COUNT [TEST] [--since REV]" >&2
  exit 1
}
since=
args=()
while [ $# -gt 0 ]; do
  case $1 in
    --since) [ $# -ge 2 ] || usage; since=$2; shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done
[ ${#args[@]} -ge 2 ] || usage
units=${args[0]}
unit=${units%%,*}
if ! [[ ${args[1]} =~ ^[1-9][0-9]*$ ]]; then
  echo "mutants_draw: COUNT must be a positive number" >&2
  exit 1
fi
count=${args[1]}
test_name=${args[2]:-}
root=$(cd "$(dirname "$0")/.." && pwd)
table=$root/doc/mutants.rst
cd "$root"

# UNIT FILES
# A unit takes shk_UNIT.sv, shk_UNIT_*.sv and the files named after it in
# dv/mutants/units.list. Files that a longer listed unit takes are left to it,
# so bira does not draw from bira_engine.
units_list=dv/mutants/units.list
listed=$(sed 's/#.*//' "$units_list" 2>/dev/null | awk 'NF' || true)
unit_files() {
  local name=$1 extra others
  extra=$(awk -v u="$name" '$1 == u { for (i = 2; i <= NF; i++) print $i }' <<<"$listed")
  others=$(awk -v u="$name" '$1 != u && index($1, u "_") == 1 {
    print "^shk_" $1 "(_[a-z0-9_]+)?\\.sv$"
    for (i = 2; i <= NF; i++) print "^" $i "$"
  }' <<<"$listed")
  grep -vE '^\s*(#|//|$)' rtl/shk.f |
    grep -E "^shk_${name}(_[a-z0-9_]+)?\.sv$|$(printf '^%s$|' $extra)^$" |
    { if [ -n "$others" ]; then grep -vE "$(paste -sd'|' <<<"$others")"; else cat; fi; } |
    sed 's|^|rtl/|' || true
}
files=$(for name in ${units//,/ }; do unit_files "$name"; done | sort -u)
if [ -z "$files" ]; then
  echo "mutants_draw: no file of unit '$units' in rtl/shk.f" >&2
  exit 1
fi
# A unit is drawn once, and a later feature draws again only from the lines it added.
if [ -z "$since" ] && [ -f "$table" ] && grep -qE "^   \"M[0-9]+\", \"$unit\"," "$table"; then
  echo "mutants_draw: unit '$unit' already has rows in doc/mutants.rst; draws only add rows once" >&2
  exit 1
fi
if [ -z "$test_name" ]; then
  test_name=$(cat dv/tests/*.list 2>/dev/null | grep -oE "^${unit}[A-Za-z0-9_]*" | head -n 1 || true)
  test_name=${test_name:-none}
fi

# CHANGED LINES
# With --since, a feature that changes released units draws only from the lines
# that it added since REV, as FILE:LINE in the working tree.
changed=
if [ -n "$since" ]; then
  git rev-parse --verify -q "$since^{commit}" >/dev/null || { echo "mutants_draw: no revision $since" >&2; exit 1; }
  changed=$(git diff -U0 "$since" -- $files | awk '
    /^\+\+\+ / { file = substr($2, 3) }
    /^@@ / { split($3, range, ","); line = substr(range[1], 2); count = (range[2] == "") ? 1 : range[2]
             for (i = 0; i < count; i++) print file ":" line + i }')
  if [ -z "$changed" ]; then
    echo "mutants_draw: no line of '$units' changed since $since" >&2
    exit 1
  fi
fi

# CANDIDATES
# One line per possible fault: class, file, line, old text, new text.
candidates=$(python3 - $files <<'PY'
import re
import sys

CONTROL = re.compile(
    r"\b(if|else|case[zx]?)\b|state|valid|ready|hold|busy|done|start|enable|_en\b|\ben_|"
    r"\breq\b|_req\b|ack\b|take|push|pop|full|empty|sel\b|shift|capture|update|abort|lock|owner")
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|import|genvar|for|function|task|endmodule|`)|"
    r"\$(display|error|fatal|warning|info|finish)|\brst_n\b|_rst_n\b|begin\s*:\s*g_")
DECLARATION = re.compile(r"^\s*(localparam|parameter|typedef|module)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b")


def is_assignment(code, position):
    """A '<=' outside brackets with no '=' before it on the line is a nonblocking assignment."""
    depth = 0
    for index, char in enumerate(code[:position]):
        depth += {"(": 1, "[": 1, "{": 1, ")": -1, "]": -1, "}": -1}.get(char, 0)
        if depth == 0 and char == "=" and code[index - 1] not in "=!<>" and code[index + 1] != "=":
            return False
    return depth == 0

OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" <= ", " < "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \+ 1(?![0-9])", " - 1"),
    (r" - 1(?![0-9])", " + 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " ~^ "),
    (r"~(?=[A-Za-z_(])", ""),
    (r"!(?=[A-Za-z_(])", ""),
]


def negate_if(code):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[start + 4:index]
            return code[:start] + "if (!(" + inner + "))" + code[index + 1:]
    return None


for path in sys.argv[1:]:
    in_assertion = False
    in_declaration = False
    sim_only = 0
    for number, line in enumerate(open(path), 1):
        code = line.split("//", 1)[0].rstrip()
        text = line.strip()
        if sim_only:
            if re.match(r"\s*`if", code):
                sim_only += 1
            elif re.match(r"\s*`endif", code):
                sim_only -= 1
            continue
        if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
            sim_only = 1
            continue
        if not code.strip():
            continue
        if in_assertion or ASSERTION.search(code):
            in_assertion = not code.endswith(";")
            continue
        # Constants, headers and generate conditions only change the build.
        if in_declaration or DECLARATION.search(code):
            in_declaration = not code.endswith(";")
            continue
        if SKIP_LINE.search(code):
            continue
        kind = "control" if CONTROL.search(code) else "data"
        mutants = []
        for pattern, replacement in OPERATORS:
            for match in re.finditer(pattern, code):
                if pattern == r" <= " and is_assignment(code, match.start()):
                    continue
                mutants.append(code[:match.start()] + replacement + code[match.end():])
        negated = negate_if(code)
        if negated:
            mutants.append(negated)
        for mutant in mutants:
            print("\t".join([kind, path, str(number), text, mutant.strip()]))
PY
)
if [ -z "$candidates" ]; then
  echo "mutants_draw: no line of unit '$unit' takes a fault" >&2
  exit 1
fi

# DRAW
# Half of the lines come from control logic and half from the datapath, and a
# class that runs short is made up from the other.
draw_lines() {
  awk -F'\t' -v kind="$1" '$1 == kind { print $2 ":" $3 }' <<<"$candidates" | sort -u |
    { if [ -n "$changed" ]; then grep -xF -f <(echo "$changed"); else cat; fi; } | shuf || true
}
control_lines=$(draw_lines control)
data_lines=$(draw_lines data)
control_count=$(((count + 1) / 2))
data_count=$((count - control_count))
control_have=$(grep -c . <<<"$control_lines" || true)
data_have=$(grep -c . <<<"$data_lines" || true)
if [ "$control_have" -lt "$control_count" ]; then
  data_count=$((count - control_have))
  control_count=$control_have
elif [ "$data_have" -lt "$data_count" ]; then
  control_count=$((count - data_have))
  data_count=$data_have
fi
chosen=$( (head -n "$control_count" <<<"$control_lines"; head -n "$data_count" <<<"$data_lines") |
  grep . || true)
if [ "$(grep -c . <<<"$chosen")" -lt "$count" ]; then
  echo "mutants_draw: unit '$unit' has fewer than $count lines that take a fault" >&2
  exit 1
fi

# TABLE
if [ ! -f "$table" ]; then
  cat >"$table" <<'RST'
Mutants
=======

Each row below is a deliberate bug, a one-line change to the RTL that a test
must catch. The mutant script applies a row only to a copy of the RTL under
``build/mutants/``, never to ``rtl/`` itself, and runs the row's catching test
on that copy. A failing test, a failed assertion or the testbench's cycle
watchdog kills the mutant. A build error or a wall-clock time-out is an error,
not a kill.

Lines were drawn with ``shuf``, half from control logic and half from the
datapath, and the fault on each line was drawn from a fixed list of operators.
Rows are only ever added. A row is removed only if it no longer builds or its
line is gone.

.. csv-table::
   :header: "Id", "Unit", "Location", "Old text", "New text", "Catching test", "Result"

RST
fi
last=$(grep -oE '^   "M[0-9]+"' "$table" | grep -oE '[0-9]+' | sort -n | tail -n 1 || true)
next=$((10#${last:-0} + 1))
quote() { printf '"%s"' "${1//\"/\"\"}"; }
rows=$(mktemp)
trap 'rm -f "$rows"' EXIT
while IFS= read -r location; do
  file=${location%:*}
  line=${location##*:}
  row=$(awk -F'\t' -v f="$file" -v l="$line" '$2 == f && $3 == l' <<<"$candidates" | shuf -n 1)
  old=$(cut -f4 <<<"$row")
  new=$(cut -f5 <<<"$row")
  printf '   %s, %s, %s, %s, %s, %s, %s\n' "$(quote "$(printf 'M%03d' "$next")")" "$(quote "$unit")" \
    "$(quote "$location")" "$(quote "$old")" "$(quote "$new")" "$(quote "$test_name")" \
    "$(quote "not run")" >>"$rows"
  next=$((next + 1))
done <<<"$chosen"

# New rows go after the last row of the table, ahead of any section that follows it.
last_row=$(grep -nE '^   "M[0-9]+",' "$table" | tail -n 1 | cut -d: -f1 || true)
if [ -n "$last_row" ]; then
  sed -i "${last_row}r $rows" "$table"
else
  cat "$rows" >>"$table"
fi
echo "mutants_draw: added $count rows for unit '$unit' to doc/mutants.rst"
