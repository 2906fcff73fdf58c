#!/bin/bash
# Runs every proof in formal/ that the formal target lists, or only the listed proofs named as
# arguments, and prints one line per proof.
# Exits 1 if any proof fails, errors, times out, is left undecided or does not run as listed.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit_s=${PROOF_TIMEOUT_S:-600}

# The limit is on the processor time of each process of a proof, because CI runs the
# proofs beside other stages, where a wall-clock limit would end a proof that only
# waited for a core. Four times the limit in wall-clock time still ends a proof that hangs.
wall_s=$((limit_s * 4))

# PROOFS
# Name, then what the proof covers: unbounded, or the depth of a bounded check. The longest
# proofs come first, so that the stage ends soon after its longest one.
proofs=(
  "fbm_tag unbounded"
  "hold unbounded"
  "fbm unbounded"
  "node depth 24"
  "lbist unbounded"
  "rep_chain unbounded"
  "ist_diag_wait unbounded"
  "bira_candidate unbounded"
  "bira_engine unbounded"
  "node_cover depth 24"
  "rep_parse unbounded"
  "hold_cover depth 26"
  "mutant_m002 unbounded"
  "mutant_m021 unbounded"
  "mutant_m038 unbounded"
  "mutant_m042 unbounded"
  "lbist_window unbounded"
  "lbist_cover depth 70"
  "auth unbounded"
  "sched unbounded"
  "seg unbounded"
  "fbm_tag_cover depth 18"
  "fbm_cover depth 44"
  "ist_diag unbounded"
  "mutant_m047 unbounded"
  "mutant_m049 unbounded"
  "mbc_pause unbounded"
  "rf_latch unbounded"
)

# CHOSEN PROOFS
# A name that is not in the list is an error, so that a misspelt proof is never skipped.
if [ $# -gt 0 ]; then
  chosen=()
  for name in "$@"; do
    found=
    for entry in "${proofs[@]}"; do
      [ "${entry%% *}" = "$name" ] && found=$entry
    done
    if [ -z "$found" ]; then
      echo "formal_run: $name is not a listed proof" >&2
      exit 1
    fi
    chosen+=("$found")
  done
  proofs=("${chosen[@]}")
fi

# Proofs run side by side, FORMAL_JOBS at a time (default one per core), and their
# lines are printed in the order of the list, with each proof's wall-clock and processor time.
jobs=${FORMAL_JOBS:-$(nproc)}
row='%-16s %-12s %4d s %9d s  %s'

run_proof() {
  local name=$1 scope=$2 work=$out/$1 file=$root/formal/$1.sby claimed start code seconds processor
  local status result TIMEFORMAT='%U %S'
  rm -rf "$work"

  # A proof listed as unbounded must run in prove mode, and a bounded one at its listed depth,
  # so that a changed .sby cannot pass with less than the list claims.
  if [ "$scope" = unbounded ]; then
    claimed=$(grep -cx 'mode prove' "$file" 2>/dev/null)
  else
    claimed=$(grep -cx "depth ${scope#depth }" "$file" 2>/dev/null)
  fi
  if [ "${claimed:-0}" != 1 ]; then
    printf "$row\n" "$name" "$scope" 0 0 "ERROR ($name.sby does not run as listed)"
    return 1
  fi
  start=$(date +%s)
  { time (cd "$root/formal" && ulimit -t "$limit_s" && timeout "$wall_s" sby -f -d "$work" \
    "$name.sby" >"$out/$name.log" 2>&1); } 2>"$out/$name.time"
  code=$?
  seconds=$(($(date +%s) - start))
  processor=$(awk '{ printf "%d", $1 + $2 + 0.5 }' "$out/$name.time" 2>/dev/null)
  status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
  if [ "$code" -eq 0 ] && [ "$status" = "PASS" ]; then
    result=pass
  elif [ "$code" -eq 124 ]; then
    result="TIMEOUT after ${wall_s} s"
  else
    result="${status:-ERROR} (exit $code, log in $out/$name.log)"
  fi
  printf "$row\n" "$name" "$scope" "$seconds" "${processor:-0}" "$result"
  [ "$result" = pass ]
}

mkdir -p "$out" || exit 1
for entry in "${proofs[@]}"; do
  name=${entry%% *}
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "$name" "${entry#* }" >"$out/$name.result" 2>&1 &
done
wait

# RESULTS
# A proof without its result line failed to run at all.
failed=0
printf '%-16s %-12s %6s %11s  %s\n' proof scope wall processor result
for entry in "${proofs[@]}"; do
  name=${entry%% *}
  line=$(cat "$out/$name.result" 2>/dev/null)
  if [ -z "$line" ]; then
    line=$(printf "$row" "$name" "${entry#* }" 0 0 "ERROR (no result)")
  fi
  echo "$line"
  case "$line" in
    *"s  pass") ;;
    *) failed=1 ;;
  esac
done

exit "$failed"
