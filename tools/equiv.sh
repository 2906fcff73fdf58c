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
rm -rf "$out/in" "$out/synth" "$out"/eqcheck.work.* \
  "$out"/{job.yaml,layout_job.yaml,report.json,layout_report.json,check.log,layout_check.log} \
  "$out"/{check.out,layout_check.out,report.txt}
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

# SYNTHESIS
# The synthesis script runs again and writes its inner stages and the hints for
# its clock gates. The hints can change a netlist a little, so the netlist of
# this run is the one proved against the RTL.
source "$tools/kept_units.sh"
kept_units "$list"
mkdir -p synth
if ! TMPDIR=/tmp gatesyn "$tools/equiv_stages.tcl" in/hints synth "$top" "$list" "$lib" "$lef" \
  "$sdc" "$threads" "${keep[@]}" >synth/synth.log 2>&1; then
  tail -20 synth/synth.log
  echo "equiv: the synthesis for the hints failed (log in $out/synth/synth.log)"
  exit 1
fi
if [ ! -f in/hints/hints.lec ]; then
  echo "equiv: synthesis wrote no hints (log in $out/synth/synth.log)"
  exit 1
fi
gates=$(grep -c 'sg13g2_lgcp_1 ' synth/"$top".v || true)

# JOBS
# The netlist of the synthesis run is proved against the RTL. A netlist from
# the layout is then proved against that one register by register, which the
# checker decides in seconds where a direct proof of the flat, buffered netlist
# against the RTL found no answer within an hour.
if cmp -s synth/"$top".v "$netlist"; then
  layout=0
else
  layout=1
fi
cp synth/"$top".v in/net.v
sed -e "s|@TOP@|$top|g" -e "s|@LIB@|$lib|g" -e "s|@GOLDEN_X@|$golden_x|g" \
  -e "s|@BUDGET@|$budget|g" -e "s|@THREADS@|$threads|g" "$tools/equiv_job.yaml" >job.yaml
if [ "$layout" -eq 1 ]; then
  cp "$netlist" in/layout.v
  sed -e "s|@TOP@|$top|g" -e "s|@LIB@|$lib|g" -e "s|@BUDGET@|$budget|g" \
    -e "s|@THREADS@|$threads|g" "$tools/equiv_netlist_job.yaml" >layout_job.yaml
fi

# The hints name the keys that the job needs, and a key missing from the job is a
# change of synthesis that the check has not been set up for.
needed=$(sed -n 's/^# the job needs //p' in/hints/hints.lec)
while read -r key; do
  if [ -n "$key" ] && ! grep -qxF "$key" job.yaml; then
    echo "equiv: the hints need '$key', which the job lacks"
    exit 1
  fi
done <<<"$needed"

verdict() {
  case $1 in
    0) echo "equivalent" ;;
    1) echo "NOT equivalent" ;;
    2) echo "no answer" ;;
    3) echo "the netlist was refused" ;;
    4) echo "the job, a library or the reference was refused" ;;
    *) echo "the checker could not run" ;;
  esac
}

run_job() {
  local job=$1 output=$2 start
  start=$(date +%s)
  set +e
  eqcheck --config "$job" >"$output" 2>&1
  code=$?
  set -e
  seconds=$(($(date +%s) - start))
}

# CHECKS
run_job job.yaml check.out
rtl_code=$code
rtl_result="$(verdict $code) (exit $code) after $seconds s of $budget"
layout_code=0
layout_result="not run, the netlist is that of the synthesis run"
if [ "$layout" -eq 1 ]; then
  if [ "$rtl_code" -eq 0 ]; then
    run_job layout_job.yaml layout_check.out
    layout_code=$code
    layout_result="$(verdict $code) (exit $code) after $seconds s of $budget"
  else
    layout_code=1
    layout_result="not run, the synthesized netlist was not proved"
  fi
fi

{
  echo "netlist              $netlist"
  echo "reference            $list, top $top"
  echo "x of the RTL         $golden_x"
  echo "clock gates          $gates in the synthesized netlist"
  echo "keys of the hints    $(echo $needed)"
  echo "synthesis to RTL     $rtl_result"
  echo "netlist to synthesis $layout_result"
  echo
  echo "x in the reference, free under dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' in/ref.findings | sed 's/^/  /' || echo "  none"
  echo "latches in the reference:"
  grep -E '^latch ' in/ref.findings | sed 's/^/  /' || echo "  none"
  echo
  echo "synthesis to RTL:"
  grep -vE 'search is at work' check.out | sed 's/^/  /'
  if [ -f layout_check.out ]; then
    echo "netlist to synthesis:"
    grep -vE 'search is at work' layout_check.out | sed 's/^/  /'
  fi
} >report.txt
cat report.txt
if [ "$rtl_code" -ne 0 ] || [ "$layout_code" -ne 0 ]; then
  echo "equiv: FAILED (report in $out/report.txt)"
  exit 1
fi
