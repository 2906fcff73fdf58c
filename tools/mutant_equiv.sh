#!/bin/bash
# Proves a planted bug's copy of the RTL equal to the RTL for one module: the
# original as a word-level reference, the copy synthesized, compared with the
# copy's registers free. Prints "equivalent" and exits 0 only on a proof.
set -euo pipefail
if [ $# -ne 4 ]; then
  echo "usage: $0 TOP GOLDEN_RTL_DIR MUTANT_RTL_DIR OUT_DIR" >&2
  exit 2
fi
top=$1
golden=$(cd "$2" && pwd)
mutant=$(cd "$3" && pwd)
out=$4
lib=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
lef=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lef/sg13g2_tech.lef

# The checker wants its inputs one folder below its working folder.
mkdir -p "$out/in"
cd "$out"
gatesyn ref --top "$top" --lib "$lib" -o in/ref.v -F "$golden/shk.f" >ref.log 2>&1
gatesyn --top "$top" --lib "$lib" --lef "$lef" --same-polarity -o in/net.v -F "$mutant/shk.f" \
  >synth.log 2>&1
cat >job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$lib']
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: 600
JOB
set +e
eqcheck --config job.yaml >check.log 2>&1
code=$?
set -e
grep -m1 'Verdict' check.log | sed 's/^.*Verdict: //' || true
if [ "$code" -eq 0 ]; then
  echo "equivalent"
fi
exit "$code"
