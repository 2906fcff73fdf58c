#!/bin/bash
# Proves one row of doc/mutants.rst equivalent to the RTL, with SymbiYosys where the row
# has a proof in formal/ and with the equivalence checker otherwise. Prints
# "equivalent" and exits 0 only on a full proof, exits 1 when the proof found a difference
# and 2 on anything else (no proof for the row, a setup fault, an error or a time-out).
set -uo pipefail

if [ $# -ne 1 ] && [ $# -ne 3 ]; then
  echo "usage: $0 ID [MUTANT_RTL_DIR OUT_DIR]" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
id=$1
name=mutant_$(echo "$id" | tr '[:upper:]' '[:lower:]')
limit_s=${PROOF_TIMEOUT_S:-600}

# MUTANT RTL
# The mutant runner passes its own copy. Run alone, the row is applied the way the runner
# applies it, so the proof is always checked against the row of the table.
if [ $# -eq 3 ]; then
  mutant_rtl=$(cd "$2" && pwd) || exit 2
  mkdir -p "$3" || exit 2
  out=$(cd "$3" && pwd)
else
  out=$root/build/formal/$name
  mutant_rtl=$out/rtl
  rm -rf "$mutant_rtl"
  mkdir -p "$out"
  cp -r "$root/rtl" "$mutant_rtl" || exit 2
  python3 - "$root" "$id" "$mutant_rtl" <<'EOF' || exit 2
import sys
sys.path.insert(0, sys.argv[1] + "/scripts")
import mutants_run
_, mutants = mutants_run.read_table()
rows = [mutant for mutant in mutants if mutant.id == sys.argv[2]]
if len(rows) != 1:
    sys.exit(f"mutant_proof: {sys.argv[2]} is not a row of doc/mutants.rst")
problem = mutants_run.apply(rows[0], sys.argv[3])
if problem:
    sys.exit(f"mutant_proof: {problem}")
EOF
fi

# EQUIVALENCE CHECK
# A row without a formal proof of its own is checked by the equivalence checker on the
# row's unit: the copy synthesized against the RTL.
if [ ! -f "$root/formal/$name.sby" ]; then
  unit=$(python3 - "$root" "$id" <<'EOF'
import sys
sys.path.insert(0, sys.argv[1] + "/scripts")
import mutants_run
_, mutants = mutants_run.read_table()
print("".join(mutant.unit for mutant in mutants if mutant.id == sys.argv[2]))
EOF
)
  if [ -z "$unit" ]; then
    echo "mutant_proof: $id is not a row of doc/mutants.rst" >&2
    exit 2
  fi
  "$root/tools/mutant_equiv.sh" "shk_$unit" "$root/rtl" "$mutant_rtl" "$out/equiv"
  code=$?
  [ "$code" -le 1 ] && exit "$code"
  exit 2
fi

# PROOF
work=$out/sby
rm -rf "$work"
cd "$root/formal" || exit 2
timeout "$limit_s" sby -f -d "$work" "$name.sby" >"$out/sby.log" 2>&1
code=$?
tail -n 3 "$out/sby.log"
status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
if [ "$status" != "PASS" ] && [ "$status" != "FAIL" ]; then
  echo "mutant_proof: the proof of $id did not close (${status:-no status}, exit $code), see $work" >&2
  exit 2
fi

# SAME MUTANT
# The .sby file applies the row itself. Its copies under src/mutant must be exactly the
# files that the row changes, or the proof is about another change.
changed=$(diff -rq "$root/rtl" "$mutant_rtl" | sed -n "s|^Files $root/rtl/\\([^ ]*\\) and .* differ\$|\\1|p")
if [ -z "$changed" ] || [ "$(diff -rq "$root/rtl" "$mutant_rtl" | wc -l)" -ne "$(echo "$changed" | wc -l)" ]; then
  echo "mutant_proof: the mutant RTL of $id does not differ from rtl/ by changed files only" >&2
  exit 2
fi
proved=$(cd "$work/src/mutant" 2>/dev/null && ls | sort)
if [ "$proved" != "$(echo "$changed" | sort)" ]; then
  echo "mutant_proof: formal/$name.sby changes '$proved', the row changes '$changed'" >&2
  exit 2
fi
for file in $changed; do
  if ! cmp -s "$mutant_rtl/$file" "$work/src/mutant/$file"; then
    echo "mutant_proof: formal/$name.sby does not make the change of row $id in $file" >&2
    exit 2
  fi
done

# RESULT
if [ "$code" -eq 0 ] && [ "$status" = "PASS" ]; then
  echo "equivalent"
  exit 0
fi
if [ "$status" = "FAIL" ]; then
  echo "mutant_proof: $id differs from the RTL, see $work" >&2
  exit 1
fi
echo "mutant_proof: sby reported $status but exited with $code, see $work" >&2
exit 2
