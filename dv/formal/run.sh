#!/usr/bin/env bash
# usage: dv/formal/run.sh [build dir], from the repository root; FORMAL_ONLY="name ..." picks proofs
# Runs the proofs of dv/formal/proofs.lst and prints one line
# per proof. Anything but a pass fails the run: a counterexample, an undecided
# induction, a tool error or a time-out.
set -u
out=${1:-build/formal}

limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"

mapfile -t proofs < <(sed -e 's/#.*//' dv/formal/proofs.lst | awk 'NF')
status=0
ran=0
printf '%-18s %-6s %-6s %-10s %s\n' proof mode depth verdict seconds
for line in "${proofs[@]}"; do
  set -- $line
  name=$1
  sby_file=$2
  if [ -n "${FORMAL_ONLY:-}" ] && ! grep -qw "$name" <<< "$FORMAL_ONLY"; then
    continue
  fi
  ran=$((ran + 1))
  mode=$(awk '$1 == "mode" {print $2; exit}' "$sby_file")
  depth=$(awk '$1 == "depth" {print $2; exit}' "$sby_file")
  start=$(date +%s)
  timeout "$limit" sby -f -d "$out/$name" "$sby_file" > "$out/$name.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/$name.log" | tail -1)
  if [ "$rc" -eq 124 ]; then
    verdict=TIMEOUT
  elif [ -z "$verdict" ]; then
    verdict=ERROR
  fi
  printf '%-18s %-6s %-6s %-10s %s\n' "$name" "${mode:-?}" "${depth:-?}" "$verdict" "$seconds"
  if [ "$verdict" != PASS ] || [ "$rc" -ne 0 ]; then
    grep -E 'failed assertion|ERROR|summary:.*FAIL' "$out/$name.log" | head -5
    status=1
  fi
done

if [ "$ran" -eq 0 ]; then
  echo "formal: no proof ran"
  exit 1
fi
if [ "$status" -eq 0 ]; then
  echo "formal: $ran proofs passed"
else
  echo "formal: FAILED"
fi
exit $status
