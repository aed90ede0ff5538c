#!/usr/bin/env bash
# usage: run_suite.sh BUILD_DIR tests.lst...
set -u
build=$1
shift
logs=$build/logs
mkdir -p "$logs" "$build/coverage"
known=dv/known_issues.lst
jobs=${JOBS:-$(nproc)}

run_one() {
  local name=$1 bin=$2
  shift 2
  local top exe log
  log=$logs/$name.log
  exe=$(ls "$build/$bin"/V* 2>/dev/null | grep -v '\.' | head -1)
  if [ -z "$exe" ]; then
    echo "missing binary for build $bin" > "$log"
    echo "FAIL $name"
    return
  fi
  local coverage=()
  rm -f "$build/coverage/$name.dat"
  if [ "${COVERAGE:-0}" = 1 ] && grep -qs '^VM_COVERAGE = 1' "$build/$bin"/V*_classes.mk; then
    coverage=("+verilator+coverage+file+$build/coverage/$name.dat")
  fi
  local TIMEFORMAT='%0R %0U %0S' rc seconds user system
  { time timeout 1800 "$exe" "$@" "${coverage[@]}" > "$log" 2>&1; } 2> "$logs/$name.time"
  rc=$?
  read -r seconds user system < "$logs/$name.time"
  if [ $rc -eq 0 ] && [ "$(grep -v '^- ' "$log" | grep -c '^TEST PASSED')" -ge 1 ] \
    && ! grep -q 'TEST FAILED' "$log"; then
    echo "PASS $name ($seconds s, cpu $((user + system)) s)"
  else
    echo "FAIL $name (exit $rc, $seconds s, cpu $((user + system)) s)"
  fi
}
export -f run_one
export build logs COVERAGE

# every Murphi counterexample trace needs its top-level replay, top_murphi_<trace name>
untested=0
traces=$(ls dv/tests/cases/murphi/*_trace.txt 2>/dev/null)
if [ -z "$traces" ]; then
  echo "FAIL no Murphi traces found in dv/tests/cases/murphi"
  untested=1
fi
for trace in $traces; do
  name=$(basename "$trace" _trace.txt)
  test=top_murphi_$name
  # the reference rule's trace is replayed by the release 1.0 test of the same race
  [ "$name" = reference_rule ] && test=top_murphi_release_before_fwd
  if ! sed -e 's/#.*//' dv/top/tests.lst | awk -v n="$test" '$1 == n {f=1} END {exit !f}'; then
    echo "FAIL $trace has no test $test in dv/top/tests.lst"
    untested=$((untested + 1))
  fi
done

# Runs are started longest first, so that a long top-level run does not start last
# and keep one job busy after the others are done. A run's length is taken as the
# size of its binary, times its +max_cycles over the default of 200000.
lines=$(cat "$@" | sed -e 's/#.*//' | awk 'NF' | while read -r name bin args; do
  exe=$(ls "$build/$bin"/V* 2>/dev/null | grep -v '\.' | head -1)
  size=0
  [ -n "$exe" ] && size=$(stat -c %s "$exe")
  cycles=$(sed -n -e 's/.*+max_cycles=\([0-9]*\).*/\1/p' <<< "$args")
  echo "$(( size / 1000 * ${cycles:-200000} / 200000 )) $name $bin $args"
done | sort -s -k1,1nr | cut -d' ' -f2-)
results=$(printf '%s\n' "$lines" | xargs -P "$jobs" -I{} bash -c 'run_one {}')
printf '%s\n' "$results" | sort

passed=0
failed=0
known_failed=0
while read -r verdict name _; do
  [ -z "$verdict" ] && continue
  listed=0
  if [ -f "$known" ] && awk -v n="$name" '$1 == n {f=1} END {exit !f}' "$known"; then
    listed=1
  fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ $listed -eq 1 ] && echo "note: known issue $name now passes"
  elif [ $listed -eq 1 ]; then
    known_failed=$((known_failed + 1))
    echo "known issue: $name ($(awk -v n="$name" '$1 == n {$1=""; print}' "$known"))"
  else
    failed=$((failed + 1))
    echo "--- $logs/$name.log (tail)"
    tail -15 "$logs/$name.log"
  fi
done <<< "$results"

total=$((passed + failed + known_failed))
if [ $total -eq 0 ]; then
  echo "no tests ran"
  exit 1
fi
cpu=$(awk '{ sub(/.*cpu /, ""); t += $1 } END { print t + 0 }' <<< "$results")
echo "test runs: $total, $cpu s of cpu"
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[ $untested -eq 0 ] || echo "Murphi traces without a top-level test: $untested"
[ $failed -eq 0 ] && [ $untested -eq 0 ]
