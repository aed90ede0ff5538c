#!/usr/bin/env bash
# usage: syn/synth.sh <top module> <work folder>, summary in <work folder>/<top>/summary.txt
set -euo pipefail

top=${1:?usage: syn/synth.sh <top module> <work folder>}
work=$(mkdir -p "${2:?usage: syn/synth.sh <top module> <work folder>}" && cd "$2" && pwd)/$top
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the flow directory of OpenROAD-flow-scripts}"

# a flat netlist past this many cells is timed module by module
flat_limit=${SYNTH_FLAT_LIMIT:-4000000}

# Yosys and OpenSTA share the machine, so both are stopped at 12 GB.
ulimit -v 12000000

# yosys abc hangs on a long TMPDIR
export TMPDIR=/tmp

# Instance caching lets slang give identical instances one body, so yosys
# synthesizes each distinct module and parameter set once. Every module is
# kept, small ones too, so that a unit timed on its own holds all its logic.
flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$root/syn/orfs/config.mk"
  DESIGN_NAME="$top"
  WORK_HOME="$work"
  FLOW_VARIANT=synth
  SYNTH_ARGS=-noabc
  SYNTH_SLANG_ARGS=--disable-instance-caching=false
  SYNTH_MINIMUM_KEEP_SIZE=0
  NUM_CORES=2)
results=$work/results/asap7/$top/synth
stat=$work/reports/asap7/$top/synth/synth_stat.txt
sta_dir=$work/sta
rm -rf "$sta_dir"
mkdir -p "$sta_dir"

# synthesis, one netlist module per distinct RTL module and parameter set
"${flow[@]}" "$results/1_2_yosys.v"

STA_LIBS=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
test -n "$STA_LIBS"
export STA_LIBS
export STA_NETLIST=$results/1_2_yosys.v
export STA_SDC=$root/syn/orfs/constraints.sdc

time_module() {
  STA_MODULE=$1 sta -no_init -no_splash -exit "$root/syn/synth_sta.tcl" \
    > "$sta_dir/$1.rpt" 2>&1 || { tail -20 "$sta_dir/$1.rpt"; return 1; }
  grep -E '^(timed|worst) ' "$sta_dir/$1.rpt" >> "$sta_dir/timing.txt"
}

# the whole netlist if it fits in memory, else every module with its port budgets
flat=$(awk '/=== design hierarchy ===/ {h = 1} h && $NF == "cells" {print $1; exit}' "$stat")
test -n "$flat"
if [ "$flat" -le "$flat_limit" ]; then
  echo "mode flat $top $flat cells" > "$sta_dir/timing.txt"
  time_module "$top"
else
  echo "mode units $top $flat cells over $flat_limit" > "$sta_dir/timing.txt"
  python3 "$root/syn/synth_summary.py" --units "$top" "$flat_limit" "$stat" > "$sta_dir/units.txt"
  grep '^untimed ' "$sta_dir/units.txt" >> "$sta_dir/timing.txt"
  for module in $(awk '$1 == "time" {print $2}' "$sta_dir/units.txt"); do
    time_module "$module"
  done
fi

python3 "$root/syn/synth_summary.py" "$stat" "$sta_dir/timing.txt" | tee "$work/summary.txt"
exit "${PIPESTATUS[0]}"
