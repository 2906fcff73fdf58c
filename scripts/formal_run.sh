#!/bin/bash
# Runs every proof in formal/ that the formal target lists and prints one line per proof.
# Exits 1 if any proof fails, errors, times out or is left undecided.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit_s=${PROOF_TIMEOUT_S:-300}

# PROOFS
# Name, then what the proof covers: unbounded, or the depth of a bounded check.
proofs=(
  "bira_candidate unbounded"
  "bira_engine unbounded"
  "node depth 24"
  "node_cover depth 24"
  "rep_parse unbounded"
  "rep_chain unbounded"
  "hold unbounded"
  "hold_cover depth 26"
  "mutant_m002 unbounded"
  "mutant_m021 unbounded"
)

mkdir -p "$out" || exit 1
failed=0
for entry in "${proofs[@]}"; do
  name=${entry%% *}
  scope=${entry#* }
  work=$out/$name
  rm -rf "$work"
  start=$(date +%s)
  (cd "$root/formal" && timeout "$limit_s" sby -f -d "$work" "$name.sby" >"$out/$name.log" 2>&1)
  code=$?
  seconds=$(($(date +%s) - start))
  status=$(cut -d' ' -f1 "$work/status" 2>/dev/null)
  if [ "$code" -eq 0 ] && [ "$status" = "PASS" ]; then
    result=pass
  elif [ "$code" -eq 124 ]; then
    result="TIMEOUT after ${limit_s} s"
    failed=1
  else
    result="${status:-ERROR} (exit $code, log in $out/$name.log)"
    failed=1
  fi
  printf '%-16s %-12s %4d s  %s\n' "$name" "$scope" "$seconds" "$result"
done

exit "$failed"
