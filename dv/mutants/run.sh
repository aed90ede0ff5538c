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

# A fault that replaces a whole condition or right-hand side can be made a runtime switch in
# the copy, so that rows of one testbench share one build. The line then takes the fault only
# when its test runs with +fault_<id>=1, and keeps the product's logic otherwise.
switch_text() {
  local id=$1 old=$2 new=$3
  local on="\$test\$plusargs(\"fault_$id=1\")"
  local cond='^(if|end else if) \((.*)\) begin$'
  local set='^(assign +)?([][A-Za-z0-9_.:]+) +(<=|=) +(.*);$'
  local old_head old_body
  if [[ $old =~ $cond ]]; then
    old_head=${BASH_REMATCH[1]} old_body=${BASH_REMATCH[2]}
    [[ $new =~ $cond ]] && [ "${BASH_REMATCH[1]}" = "$old_head" ] || return 0
    echo "$old_head (($on) ? (${BASH_REMATCH[2]}) : ($old_body)) begin"
  elif [[ $old =~ $set ]]; then
    old_head="${BASH_REMATCH[1]}${BASH_REMATCH[2]} ${BASH_REMATCH[3]}" old_body=${BASH_REMATCH[4]}
    [[ $new =~ $set ]] && [ "${BASH_REMATCH[1]}${BASH_REMATCH[2]} ${BASH_REMATCH[3]}" = "$old_head" ] \
      || return 0
    echo "$old_head ($on) ? (${BASH_REMATCH[4]}) : ($old_body);"
  fi
}

# cpu seconds of the waited children of the calling shell into the named variable; the
# times builtin must run in that shell, not in a pipe or command substitution
child_cpu() {
  times > "$2"
  printf -v "$1" '%s' "$(awk 'NR == 2 { for (i = 1; i <= NF; i++) { split($i, part, /[ms]/); t += part[1] * 60 + part[2] } }
    END { printf "%.1f", t }' "$2")"
  rm -f "$2"
}

row_fields() {
  awk -F'\t' -v n="$1" '$1 == n' "$table"
}

# one copy of the tree with the faults of the given rows, built once, then each row's test
run_group() {
  local first=$1 shared=$(($# > 1))
  local dir=$work/$first log=$work/$first.log
  local -A state test_of
  local id unit file line kind op old new test found indent
  local start built
  child_cpu start "$work/$first.times"
  rm -rf "$dir"
  mkdir -p "$dir"
  (cd "$root" && tar --exclude='./build*' --exclude=./.git -cf - .) | tar -xf - -C "$dir"

  # the row names the line by number and text; after edits above it, the nearest line
  # within 40 of the number with the same text is taken, else the line is gone
  for id in "$@"; do
    IFS=$'\t' read -r _ unit file line kind op old new test <<< "$(row_fields "$id")"
    found=$(OLD_TEXT="$old" awk -v n="$line" '
      { t = $0; sub(/^[[:space:]]+/, "", t) }
      t == ENVIRON["OLD_TEXT"] { d = FNR - n; if (d < 0) d = -d; if (best == "" || d < bestd) { best = FNR; bestd = d } }
      END { if (best != "" && bestd <= 40) print best }' "$dir/$file")
    if [ -z "$found" ]; then
      state[$id]=line-gone
      continue
    fi
    if [ $shared = 1 ]; then
      new=$(switch_text "$id" "$old" "$new")
    fi
    indent=$(sed -n "${found}p" "$dir/$file" | sed -e 's/[^[:space:]].*//')
    NEW_TEXT="$indent$new" awk -v n="$found" 'FNR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$dir/$file" > "$dir/$file.mut" && mv "$dir/$file.mut" "$dir/$file"
    test_of[$id]=$test
  done

  # every row of a group names a test of the same testbench
  local tline build="" args
  for id in "$@"; do
    [ -n "${state[$id]:-}" ] && continue
    tline=$(cat "$root"/dv/*/tests.lst | sed -e 's/#.*//' | awk -v t="${test_of[$id]}" '$1 == t')
    if [ -z "$tline" ]; then
      state[$id]=no-test
    else
      build=$(awk '{print $2}' <<< "$tline")
    fi
  done
  if [ -n "$build" ] && ! make -C "$dir" "build-$build" BUILD="$dir/build" > "$log" 2>&1; then
    for id in "$@"; do state[$id]=${state[$id]:-no-build}; done
  fi
  cp "$log" "$work/$first.build.log"
  child_cpu built "$work/$first.times"

  local exe rc verdict cpu before after note
  exe=$(ls "$dir/build/$build"/V* 2>/dev/null | grep -v '\.' | head -1)
  for id in "$@"; do
    child_cpu before "$work/$first.times"
    verdict=${state[$id]:-}
    if [ -z "$verdict" ]; then
      tline=$(cat "$root"/dv/*/tests.lst | sed -e 's/#.*//' | awk -v t="${test_of[$id]}" '$1 == t')
      args=$(cut -d' ' -f3- <<< "$tline" | sed -e "s/^$build\$//")
      [ $shared = 1 ] && args="$args +fault_$id=1"
      log=$work/$id.log
      [ "$id" = "$first" ] || cp "$work/$first.build.log" "$log"
      echo "- test of $id: $args" >> "$log"
      # a wall-clock time-out is not a kill, the testbench watchdog is
      (cd "$dir" && timeout 900 "$exe" $args) > "$work/$id.test.log" 2>&1
      rc=$?
      cat "$work/$id.test.log" >> "$log"
      if [ $rc -eq 124 ]; then
        verdict=timeout
      elif [ $rc -ne 0 ] || grep -q 'TEST FAILED' "$work/$id.test.log" \
        || ! grep -q '^TEST PASSED' "$work/$id.test.log"; then
        verdict=killed
      else
        verdict=survived
      fi
    fi
    child_cpu after "$work/$first.times"
    if [ "$id" = "$first" ]; then
      cpu=$(awk -v a="$after" -v s="$start" 'BEGIN { printf "%d\n", a - s + 0.5 }')
      note=""
      [ $shared = 1 ] && note=", the shared build included"
    else
      cpu=$(awk -v a="$after" -v b="$before" 'BEGIN { printf "%d\n", a - b + 0.5 }')
      note=", on the build of $first"
    fi
    echo "$id $verdict (cpu $cpu s$note)"
  done
  awk -v b="$built" -v s="$start" 'BEGIN { printf "%d\n", b - s + 0.5 }' > "$work/$first.build_cpu"
  rm -rf "$dir" "$work/$first.build.log"
  for id in "$@"; do rm -f "$work/$id.test.log"; done
}
export -f run_group switch_text child_cpu row_fields
export root work table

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

# A switch adds coverage points and often a member to the module, which moves every
# coverage index and the precompiled header, so a switched copy recompiles its whole
# testbench where a copy with one plain fault recompiles a few files. Rows that can be
# switches therefore share a copy only when at least three of them name tests of one unit
# testbench. Rows on the top-level benches keep plain copies, whose few changed files
# compile in minutes where the whole bench takes a quarter of an hour.
keyed=$(printf '%s\n' "$rows" | while IFS=$'\t' read -r id unit file line kind op old new test; do
  switched=0
  [ -n "$(switch_text "$id" "$old" "$new")" ] && switched=1
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$switched" "$file" "$line" "$test"
done)
groups=$(printf '%s\n' "$keyed" | awk -F'\t' '
  NR == FNR { sub(/#.*/, ""); if (NF) { split($0, word, " "); bench[word[1]] = word[2] }; next }
  {
    id[++n] = $1; home[n] = bench[$5]
    key[n] = $1
    if ($2 && home[n] !~ /^top_/ && !(($3, $4) in used)) { key[n] = home[n]; used[$3, $4] = 1 }
    size[key[n]]++
  }
  END {
    for (i = 1; i <= n; i++) {
      k = size[key[i]] >= 3 ? key[i] : id[i]
      if (!(k in members)) order[++m] = k
      members[k] = members[k] " " id[i]; bench_of[k] = home[i]
    }
    for (i = 1; i <= m; i++) print bench_of[order[i]] "\t" substr(members[order[i]], 2)
  }
' <(cat "$root"/dv/*/tests.lst) -)

# The first group of each testbench runs in a first wave and the others after it, so
# that the compiler cache holds every testbench before a second copy of it compiles.
# Groups of one testbench share all C++ that their faults leave alone.
waves=$(printf '%s\n' "$groups" | awk -F'\t' '{ print (seen[$1]++ ? 2 : 1) "\t" $2 }')

run_wave() {
  awk -F'\t' -v w="$1" '$1 == w { print $2 }' <<< "$waves" \
    | xargs -r -P "$jobs" -I{} bash -c 'run_group {}'
}
results=$(run_wave 1; run_wave 2)
printf '%s\n' "$results" | sort
for file in "$work"/*.build_cpu; do
  [ -f "$file" ] || continue
  id=$(basename "$file" .build_cpu)
  members=$(awk -F'\t' -v n="$id" '$2 ~ "^" n "( |$)" { print $2 }' <<< "$waves")
  [ "$members" = "$id" ] || echo "shared copy of $members: build $(cat "$file") s of cpu"
  rm -f "$file"
done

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
