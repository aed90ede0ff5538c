#!/usr/bin/env bash
# usage: run.sh [ID...]   (default: every row of an enabled unit)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled.lst
waivers=$root/dv/mutants/waivers.tsv
proofs=$root/dv/mutants/equivalent.tsv
work=${MUTANT_BUILD:-$root/build/mutants}
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir=$work/$id log=$work/$id.log
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && tar --exclude='./build*' --exclude=./.git -cf - .) | tar -xf - -C "$dir"

  # the row names the line by number and text; after edits above it, the nearest line
  # within 40 of the number with the same text is taken, else the line is gone
  line=$(OLD_TEXT="$old" awk -v n="$line" '
    { t = $0; sub(/^[[:space:]]+/, "", t) }
    t == ENVIRON["OLD_TEXT"] { d = FNR - n; if (d < 0) d = -d; if (best == "" || d < bestd) { best = FNR; bestd = d } }
    END { if (best != "" && bestd <= 40) print best }' "$dir/$file")
  if [ -z "$line" ]; then
    echo "$id line-gone"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$dir/$file" | sed -e 's/[^[:space:]].*//')
  NEW_TEXT="$indent$new" awk -v n="$line" 'FNR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$dir/$file" > "$dir/$file.mut" && mv "$dir/$file.mut" "$dir/$file"

  local tline build args
  tline=$(cat "$root"/dv/*/tests.lst | sed -e 's/#.*//' | awk -v t="$test" '$1 == t')
  if [ -z "$tline" ]; then
    echo "$id no-test"
    return
  fi
  build=$(awk '{print $2}' <<< "$tline")
  args=$(cut -d' ' -f3- <<< "$tline" | sed -e "s/^$build\$//")
  if ! make -C "$dir" "build-$build" BUILD="$dir/build" > "$log" 2>&1; then
    echo "$id no-build"
    return
  fi
  local exe
  exe=$(ls "$dir/build/$build"/V* | grep -v '\.' | head -1)
  # a wall-clock time-out is not a kill, the testbench watchdog is
  (cd "$dir" && timeout 900 "$exe" $args) >> "$log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "$id timeout"
  elif [ $rc -ne 0 ] || grep -q 'TEST FAILED' "$log" || ! grep -q '^TEST PASSED' "$log"; then
    echo "$id killed"
  else
    echo "$id survived"
  fi
  rm -rf "$dir"
}
export -f run_one

# whole seconds of cpu in the output of the times builtin, which must run in the
# shell that waited for the fault's commands, not in a subshell
cpu_seconds() {
  awk '{ for (i = 1; i <= NF; i++) { split($i, part, /[ms]/); t += part[1] * 60 + part[2] } }
    END { printf "%d\n", t + 0.5 }' "$1"
  rm -f "$1"
}
export -f cpu_seconds
export root work

rows=$(grep '^M[0-9]' "$table")
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
else
  rows=$(printf '%s\n' "$rows" | awk -F'\t' 'NR == FNR { on[$1] = 1; next } on[$2]' \
    <(sed -e 's/#.*//' "$enabled" | awk 'NF {print $1}') -)
fi
if [ -z "$rows" ]; then
  echo "no mutants selected"
  exit 1
fi

# The first row of each testbench runs in a first wave and the other rows after it, so
# that the compiler cache holds every testbench before a second copy of it compiles.
# Rows of one testbench share all C++ that their faults leave alone.
waves=$(printf '%s\n' "$rows" | awk -F'\t' '
  NR == FNR { sub(/#.*/, ""); if (NF) { split($0, word, " "); bench[word[1]] = word[2] }; next }
  { b = bench[$9]; print (seen[b]++ ? 2 : 1) "\t" $0 }' <(cat "$root"/dv/*/tests.lst) -)

run_wave() {
  awk -F'\t' -v w="$1" '$1 == w' <<< "$waves" | cut -f2- \
    | while IFS=$'\t' read -r id unit file line kind op old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -r -n 7 -P "$jobs" bash -c '
    verdict=$(run_one "$@")
    times > "$work/$1.times"
    echo "$verdict (cpu $(cpu_seconds "$work/$1.times") s)"' _
}
results=$(run_wave 1; run_wave 2)
printf '%s\n' "$results" | sort

killed=$(awk '$2 == "killed"' <<< "$results" | grep -c .)
bad=0
while read -r id verdict _; do
  case $verdict in
    killed) ;;
    survived)
      if [ -f "$proofs" ] && grep -q "^$id	" "$proofs"; then
        echo "$id survived, proved equivalent: $(grep "^$id	" "$proofs" | cut -f2-)"
      elif [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
        echo "$id survived, waived: $(grep "^$id	" "$waivers" | cut -f2-)"
      elif awk -v n="$id" '$1 == n {f=1} END {exit !f}' "$root/dv/known_issues.lst"; then
        echo "$id survived, known issue: $(awk -v n="$id" '$1 == n {$1=""; print}' "$root/dv/known_issues.lst")"
      else
        bad=$((bad + 1))
      fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
done <<< "$results"
total=$(grep -c . <<< "$results")
cpu=$(awk '{ sub(/.*cpu /, ""); t += $1 } END { print t + 0 }' <<< "$results")
echo "mutants: $total run, $cpu s of cpu"
echo "mutants: $killed killed of $total"
echo "mutants: $killed killed, $bad not killed"
[ $bad -eq 0 ]
