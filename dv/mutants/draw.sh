#!/usr/bin/env bash
# usage: draw.sh SEED UNIT TEST COUNT_CONTROL COUNT_DATA FILE...
# appends COUNT_CONTROL + COUNT_DATA new rows to mutants.tsv
# With DRAW_SINCE set to a commit, only lines added or changed since that commit are drawn.
set -euo pipefail
seed=$1 unit=$2 test=$3 want_ctrl=$4 want_data=$5
shift 5
table=$(dirname "$0")/mutants.tsv

seeded() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null; }

# fixed operator list, tried in a seeded order on each drawn line
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ && / || /'
  's/ || / \&\& /'
  's/ & / | /'
  's/ | / \& /'
  's/ + / - /'
  's/ - / + /'
  's/ < / <= /'
  's/ > / >= /'
  "s/1'b1/1'b0/"
  "s/1'b0/1'b1/"
  's/if (/if (!/'
  's/(~/(/'
  's/ ? / ? ~/'
)

# line numbers added or changed in a file since DRAW_SINCE, or every line without it
changed_lines() {
  if [ -z "${DRAW_SINCE:-}" ]; then
    awk '{ print FNR }' "$1"
    return
  fi
  git diff -U0 "$DRAW_SINCE" -- "$1" | awk '
    /^@@/ { split($3, part, ","); start = substr(part[1], 2); count = part[2] == "" ? 1 : part[2]
            for (i = 0; i < count; i++) print start + i }'
}

# candidate lines: logic statements outside assertions, declarations and comments
candidates() {
  for f in "$@"; do
    awk -v f="$f" -v lines="$(changed_lines "$f" | tr '\n' ' ')" '
      BEGIN { n = split(lines, list, " "); for (i = 1; i <= n; i++) changed[list[i]] = 1 }
      /`ifndef SYNTHESIS/ { skip = 1 }
      /`endif/ { skip = 0; next }
      skip { next }
      !(FNR in changed) { next }
      /^[[:space:]]*(\/\/|$)/ { next }
      /^[[:space:]]*(module|endmodule|import|parameter|localparam|input|output|typedef|logic|begin|end|endcase|default|assign [a-z_]+_o = [a-z_]+_[qd];)/ { next }
      /(<=|=|if \(|case \(|\?)/ { print f ":" FNR }
    ' "$f"
  done
}

is_control() { grep -Eq 'if \(|case \(|state|valid|ready|grant|credit|busy|full|empty' <<< "$1"; }

# ids follow the highest one, because a row whose line is gone leaves the table
next_id=$(( $(grep -o '^M[0-9]*' "$table" 2>/dev/null | tr -d M | sort -n | tail -1 | sed 's/^0*//') + 1 ))
got_ctrl=0
got_data=0
op_round=0
while read -r loc; do
  [ $got_ctrl -ge "$want_ctrl" ] && [ $got_data -ge "$want_data" ] && break
  file=${loc%%:*}
  line=${loc##*:}
  text=$(sed -n "${line}p" "$file")
  if is_control "$text"; then kind=control; else kind=data; fi
  if [ $kind = control ] && [ $got_ctrl -ge "$want_ctrl" ]; then continue; fi
  if [ $kind = data ] && [ $got_data -ge "$want_data" ]; then continue; fi
  grep -qF "$file	$line	" "$table" 2>/dev/null && continue
  op_round=$((op_round + 1))
  for op in $(printf '%s\n' "${!operators[@]}" | shuf --random-source=<(seeded "$seed-$op_round")); do
    new=$(sed -e "${operators[$op]}" <<< "$text")
    if [ "$new" != "$text" ]; then
      old_trim=$(sed -e 's/^[[:space:]]*//' <<< "$text")
      new_trim=$(sed -e 's/^[[:space:]]*//' <<< "$new")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" \
        "${operators[$op]}" "$old_trim" "$new_trim" "$test" >> "$table"
      next_id=$((next_id + 1))
      if [ $kind = control ]; then got_ctrl=$((got_ctrl + 1)); else got_data=$((got_data + 1)); fi
      break
    fi
  done
done < <(candidates "$@" | shuf --random-source=<(seeded "$seed"))

if [ $got_ctrl -lt "$want_ctrl" ] || [ $got_data -lt "$want_data" ]; then
  echo "draw for $unit found only $got_ctrl control and $got_data data lines" >&2
  exit 1
fi
