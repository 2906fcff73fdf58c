#!/bin/bash
set -euo pipefail
usage="usage: $0 OUT_DIR NETLIST TOP FILE_LIST --lib LIB --lef TECH_LEF --sdc SDC [--threads N] [--budget SECONDS]"
if [ $# -lt 4 ]; then
  echo "$usage" >&2
  exit 1
fi
out=$1
netlist=$(realpath "$2")
top=$3
list=$(realpath "$4")
shift 4
lib=
lef=
sdc=
threads=1
budget=3600
while [ $# -gt 0 ]; do
  case $1 in
    --lib) lib=$(realpath "$2") ;;
    --lef) lef=$(realpath "$2") ;;
    --sdc) sdc=$(realpath "$2") ;;
    --threads) threads=$2 ;;
    --budget) budget=$2 ;;
    *) echo "$usage" >&2; exit 1 ;;
  esac
  shift 2
done
if [ -z "$lib" ] || [ -z "$lef" ] || [ -z "$sdc" ]; then
  echo "$usage" >&2
  exit 1
fi
if [ ! -f "$netlist" ]; then
  echo "equiv: no netlist at $netlist"
  exit 1
fi
tools=$(realpath "$(dirname "$0")")

# The checker refuses a path through a symbolic link and inputs in its own
# folder, so it runs in the real output folder with the inputs in in/.
mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/in" "$out/synth" "$out"/eqcheck.work.* "$out"/{job.yaml,report.json,check.log,report.txt}
mkdir -p "$out/in"
cd "$out"

# REFERENCE
if ! gatesyn ref --top "$top" --lib "$lib" -o in/ref.v --findings in/ref.findings \
  -F "$list" >ref.log 2>&1; then
  cat ref.log
  echo "equiv: the reference was not written (log in $out/ref.log)"
  exit 1
fi
if grep -q '^stop' in/ref.findings; then
  grep '^stop' in/ref.findings
  echo "equiv: the reference was refused"
  exit 1
fi

# Out-of-range reads and undriven nets are x in the reference. Such an x must
# be allowed any value, and the report lists where they are.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' in/ref.findings; then
  golden_x=dont_care
fi

# HINTS
# The synthesis script runs again with its inner stages written out. The
# stages only guide the search, so a netlist from another run is still proved
# in full, only more slowly.
units="tap cfg pipe node mbc col bira bira_engine rep ist regs"
list_dir=$(dirname "$list")
files=$(grep -vE '^\s*(#|//|$)' "$list" | sed "s|^|$list_dir/|")
keep=()
for unit in $units; do
  if grep -qE "^\s*shk_${unit}(\s|#|$)" $files; then
    keep+=("shk_$unit")
  fi
done
mkdir -p synth
if ! TMPDIR=/tmp gatesyn "$tools/equiv_stages.tcl" in/stages synth "$top" "$list" "$lib" "$lef" \
  "$sdc" "$threads" "${keep[@]}" >synth/synth.log 2>&1; then
  tail -20 synth/synth.log
  echo "equiv: the synthesis for the hints failed (log in $out/synth/synth.log)"
  exit 1
fi
if cmp -s synth/"$top".v "$netlist"; then
  hints_from="the same synthesis run as the netlist"
else
  hints_from="a synthesis of the same RTL, not the run that wrote the netlist"
fi

# JOB
cp "$netlist" in/net.v
sed -e "s|@TOP@|$top|g" -e "s|@LIB@|$lib|g" -e "s|@GOLDEN_X@|$golden_x|g" \
  -e "s|@BUDGET@|$budget|g" -e "s|@THREADS@|$threads|g" "$tools/equiv_job.yaml" >job.yaml

# CHECK
start=$(date +%s)
set +e
eqcheck --config job.yaml >check.out 2>&1
code=$?
set -e
seconds=$(($(date +%s) - start))

case $code in
  0) verdict="equivalent" ;;
  1) verdict="NOT equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="the netlist was refused" ;;
  4) verdict="the job, a library or the reference was refused" ;;
  *) verdict="the checker could not run" ;;
esac
{
  echo "netlist        $netlist"
  echo "reference      $list, top $top"
  echo "hints          from $hints_from"
  echo "x of the RTL   $golden_x"
  echo "result         $verdict (exit $code) after $seconds s of $budget"
  echo
  echo "x in the reference, free under dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' in/ref.findings | sed 's/^/  /' || echo "  none"
  echo "latches in the reference:"
  grep -E '^latch ' in/ref.findings | sed 's/^/  /' || echo "  none"
  echo
  echo "checker output:"
  grep -vE 'search is at work' check.out | sed 's/^/  /'
} >report.txt
cat report.txt
if [ "$code" -ne 0 ]; then
  echo "equiv: FAILED, $verdict (report in $out/report.txt)"
  exit 1
fi
