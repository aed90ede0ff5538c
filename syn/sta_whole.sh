#!/usr/bin/env bash
# usage: syn/sta_whole.sh <synth folder of a top> <output folder>, e.g.
# build/synth/cmg_small from make synth, summary in <output folder>/summary.txt
set -euo pipefail

usage="usage: syn/sta_whole.sh <synth folder of a top> <output folder>"
synth=$(cd "${1:?$usage}" && pwd)
out=$(mkdir -p "${2:?$usage}" && cd "$2" && pwd)
top=$(basename "$synth")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the flow directory of OpenROAD-flow-scripts}"

netlist() {
  echo "$synth/$1/results/asap7/$1/synth/1_2_yosys.v"
}

# the units that synth.sh made black boxes in the job of the top
test -f "$synth/blackbox_units.tcl" || { echo "sta: no $synth/blackbox_units.tcl"; exit 1; }
units=$(awk '$1 == "blackbox" {print $2}' "$synth/blackbox_units.tcl")
test -n "$units" || { echo "sta: no units in $synth/blackbox_units.tcl"; exit 1; }
for module in $top $units; do
  test -s "$(netlist "$module")" || { echo "sta: missing netlist $(netlist "$module")"; exit 1; }
done

# STA_NODES (node numbers) keeps the units of those nodes only, for a build too
# large for memory
python3 "$root/syn/sta_netlist.py" "$synth" "$out/$top.v" ${STA_NODES:-}
netlists=("$out/$top.v")
for unit in $units; do
  netlists+=("$(netlist "$unit")")
done
duplicates=$(cat "${netlists[@]}" | sed -n 's/^module \([^ (]*\).*/\1/p' | sort | uniq -d)
if [ -n "$duplicates" ]; then
  echo "sta: modules defined in more than one netlist:" $duplicates
  exit 1
fi

libs=$(make -f "$FLOW_HOME/Makefile" --no-print-directory DESIGN_CONFIG="$root/syn/orfs/config.mk" \
  DESIGN_NAME="$top" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
test -n "$libs" || { echo "sta: no slow-corner liberty files from the flow"; exit 1; }

# OpenSTA is stopped at 8 GB and after two hours.
ulimit -v "${STA_MEMORY_KB:-8000000}"
rm -f "$out"/{whole,crossing,internal}.rpt "$out/summary.txt"
status=0
STA_LIBS=$libs STA_NETLISTS="${netlists[*]}" STA_TOP=$top STA_UNITS="$units" \
  STA_SDC=$root/syn/orfs/constraints.sdc STA_REPORTS=$out \
  /usr/bin/time -v -o "$out/sta.time" timeout "${STA_SECONDS:-7200}" \
  sta -no_init -no_splash -exit "$root/syn/sta_whole.tcl" > "$out/sta.log" 2>&1 || status=1
usage=$(awk -F': ' '/Elapsed/ {time = $2} /Maximum resident/ {kb = $2}
  END {printf "%s wall, %d MB", time, kb / 1024}' "$out/sta.time")
if [ $status -ne 0 ]; then
  tail -20 "$out/sta.log"
  echo "sta $top: FAILED after $usage, log $out/sta.log"
  exit 1
fi

# Every line of the log must be known, and every section present.
number='-?[0-9]+\.[0-9]'
known="^reset [^ ]+ [0-9]+\$"
known+="|^whole setup $number tns $number failing [0-9]+\$"
known+="|^(crossing|internal) setup $number whole $number nets [0-9]+ failing [0-9]+\$"
known+="|^(crossing|internal) unit [^ ]+ (in|out) $number\$"
known+="|^(whole|crossing|internal) $number [^ ]+ -> [^ ]+ via "
unknown=$(grep -vE "$known" "$out/sta.log" || true)
if [ -n "$unknown" ]; then
  echo "$unknown" | head -20
  echo "sta $top: FAILED on lines it cannot parse, log $out/sta.log"
  exit 1
fi
for section in '^reset ' '^whole setup ' "^whole $number" '^crossing setup ' "^crossing $number" \
  '^internal setup ' "^internal $number"; do
  grep -qE "$section" "$out/sta.log" || { echo "sta $top: no '$section' in $out/sta.log"; exit 1; }
done
for report in whole crossing internal; do
  grep -q 'slack' "$out/$report.rpt" || { echo "sta $top: no slack in $out/$report.rpt"; exit 1; }
done
cp "$out/sta.log" "$out/summary.txt"
echo "sta $top: ${STA_NODES:+units of nodes $STA_NODES only, }$usage" >> "$out/summary.txt"
cat "$out/summary.txt"
if grep -qE '^(whole|crossing|internal) setup -' "$out/summary.txt"; then
  echo "sta $top: negative setup slack"
  exit 2
fi
