#!/usr/bin/env bash
# usage: dv/formal/run.sh [build dir], from the repository root; FORMAL_ONLY="name ..." picks proofs
# Runs the proofs of dv/formal/proofs.lst, FORMAL_JOBS at a time, and prints one line
# per proof. Anything but a pass fails the run: a counterexample, an undecided
# induction, a tool error or a time-out.
set -u
out=${1:-build/formal}
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-1}
mkdir -p "$out"

run_proof() {
  local name=$1 sby_file=$2
  local mode depth rc seconds user system verdict TIMEFORMAT='%0R %0U %0S'
  mode=$(awk '$1 == "mode" {print $2; exit}' "$sby_file")
  depth=$(awk '$1 == "depth" {print $2; exit}' "$sby_file")
  { time timeout "$limit" sby -f -d "$out/$name" "$sby_file" > "$out/$name.log" 2>&1; } 2> "$out/$name.time"
  rc=$?
  read -r seconds user system < "$out/$name.time"
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/$name.log" | tail -1)
  if [ "$rc" -eq 124 ]; then
    verdict=TIMEOUT
  elif [ -z "$verdict" ]; then
    verdict=ERROR
  elif [ "$rc" -ne 0 ]; then
    verdict="$verdict,exit-$rc"
  fi
  printf '%-18s %-6s %-6s %-10s %-8s %s\n' "$name" "${mode:-?}" "${depth:-?}" "$verdict" "$seconds" "$((user + system))"
}
export -f run_proof
export out limit

# selected proofs in list order
selected=$(sed -e 's/#.*//' dv/formal/proofs.lst | awk 'NF' | while read -r name sby_file _; do
  if [ -z "${FORMAL_ONLY:-}" ] || grep -qw "$name" <<< "$FORMAL_ONLY"; then
    echo "$name $sby_file"
  fi
done)
if [ -z "$selected" ]; then
  echo "formal: no proof ran"
  exit 1
fi

# the lines come back in the order the runs end, and are printed in list order
results=$(printf '%s\n' "$selected" | xargs -P "$jobs" -L 1 bash -c 'run_proof "$@"' _)
printf '%-18s %-6s %-6s %-10s %-8s %s\n' proof mode depth verdict seconds cpu
status=0
cpu=0
ran=0
while read -r name _; do
  line=$(awk -v n="$name" '$1 == n' <<< "$results")
  ran=$((ran + 1))
  if [ -z "$line" ]; then
    printf '%-18s %-6s %-6s %s\n' "$name" ? ? NO-RESULT
    status=1
    continue
  fi
  echo "$line"
  read -r _ _ _ verdict _ proof_cpu <<< "$line"
  cpu=$((cpu + proof_cpu))
  if [ "$verdict" != PASS ]; then
    grep -E 'failed assertion|ERROR|summary:.*FAIL' "$out/$name.log" | head -5
    status=1
  fi
done <<< "$selected"

echo "formal: $ran runs, $cpu s of cpu"
if [ "$status" -eq 0 ]; then
  echo "formal: $ran proofs passed"
else
  echo "formal: FAILED"
fi
exit $status
