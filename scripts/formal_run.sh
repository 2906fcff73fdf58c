#!/bin/bash
# Runs every proof in formal/ that the formal target lists and prints one line per proof.
# Exits 1 if any proof fails, errors, times out, is left undecided or does not run as listed.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${FORMAL_OUT:-$root/build/formal}
limit_s=${PROOF_TIMEOUT_S:-600}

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
  "mutant_m038 unbounded"
  "mutant_m042 unbounded"
  "lbist unbounded"
  "lbist_cover depth 70"
  "auth unbounded"
  "sched unbounded"
)

mkdir -p "$out" || exit 1
failed=0
for entry in "${proofs[@]}"; do
  name=${entry%% *}
  scope=${entry#* }
  work=$out/$name
  rm -rf "$work"

  # A proof listed as unbounded must run in prove mode, and a bounded one at its listed depth,
  # so that a changed .sby cannot pass with less than the list claims.
  file=$root/formal/$name.sby
  if [ "$scope" = unbounded ]; then
    claimed=$(grep -cx 'mode prove' "$file" 2>/dev/null)
  else
    claimed=$(grep -cx "depth ${scope#depth }" "$file" 2>/dev/null)
  fi
  if [ "${claimed:-0}" != 1 ]; then
    printf '%-16s %-12s %4d s  %s\n' "$name" "$scope" 0 "ERROR ($name.sby does not run as listed)"
    failed=1
    continue
  fi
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
