#!/usr/bin/env bash
# usage: dv/gate/run.sh <synth folder of cmg_small> [units|whole|all|rtl], e.g. build/synth/cmg_small
# from make synth. units takes each unit's netlist alone from X through reset, whole
# runs tb_gate on the top's netlist with every unit's, and all (the default) does both.
# rtl runs tb_gate on the RTL in Verilator, which checks the bench but no X.
set -euo pipefail

usage="usage: dv/gate/run.sh <synth folder of cmg_small> [units|whole|all|rtl]"
synth=$(mkdir -p "${1:?$usage}" && cd "$1" && pwd)
mode=${2:-all}
case $mode in
  units | whole | all | rtl) ;;
  *) echo "$usage"; exit 1 ;;
esac
root=$(cd "$(dirname "$0")/../.." && pwd)
top=cmg_small

if [ "$mode" = rtl ]; then
  folder=$synth/gate/rtl
  mkdir -p "$folder"
  cd "$root"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    --x-assign unique --x-initial unique -O2 --build-jobs 2 --unroll-count 8 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -f dv/cmg_sim.f \
    dv/gate/cmg_small_flat.sv dv/gate/tb_gate.sv +define+CMG_GATE_DUT=cmg_small_flat \
    --top-module tb_gate -Mdir "$folder" > "$folder/build.log" 2>&1; then
    tail -20 "$folder/build.log"
    echo "gate rtl: build FAILED, log $folder/build.log"
    exit 1
  fi
  "$folder/Vtb_gate" > "$folder/run.log" 2>&1 || true
  grep -E '^(ERROR|FAIL|PASS)' "$folder/run.log" | head -20
  grep -q '^PASS' "$folder/run.log" && ! grep -q '^FAIL' "$folder/run.log" ||
    { echo "gate rtl: FAILED, log $folder/run.log"; exit 1; }
  echo "gate rtl: passed, log $folder/run.log"
  exit 0
fi
: "${FLOW_HOME:?FLOW_HOME must point at the flow directory of OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
out=$synth/gate
mkdir -p "$out"

# Icarus is stopped at 8 GB and after an hour per step.
ulimit -v "${GATE_MEMORY_KB:-8000000}"
limit=${GATE_SECONDS:-3600}

netlist() {
  echo "$synth/$1/results/asap7/$1/synth/1_2_yosys.v"
}

# the units that synth.sh made black boxes in the job of the top
test -f "$synth/blackbox_units.tcl" || { echo "gate: no $synth/blackbox_units.tcl"; exit 1; }
units=$(awk '$1 == "blackbox" {print $2}' "$synth/blackbox_units.tcl")
test -n "$units" || { echo "gate: no units in $synth/blackbox_units.tcl"; exit 1; }
needed=$units
[ "$mode" = units ] || needed="$top $units"
for module in $needed; do
  test -s "$(netlist "$module")" || { echo "gate: missing netlist $(netlist "$module")"; exit 1; }
done

models=("$cells"/*RVT*.v "$cells/empty.v" "$root/dv/macros/fakeregfile_128x64.sv")
status=0

times_of() {
  awk -F': ' '/Elapsed/ {time = $2} /Maximum resident/ {kb = $2}
    END {printf "%s wall, %d MB", time, kb / 1024}' "$1"
}

# compile and run one testbench, failing on a compile error, a FAIL or no PASS
simulate() {
  local name=$1 folder=$out/$1
  shift
  mkdir -p "$folder"
  if ! /usr/bin/time -v -o "$folder/compile.time" timeout "$limit" \
    iverilog -g2012 -o "$folder/sim.vvp" "$@" > "$folder/compile.log" 2>&1; then
    grep -v ': sorry: ifnone' "$folder/compile.log" | tail -20
    echo "gate $name: compile FAILED after $(times_of "$folder/compile.time"), log $folder/compile.log"
    return 1
  fi
  local result=0
  /usr/bin/time -v -o "$folder/run.time" timeout "$limit" vvp -n "$folder/sim.vvp" \
    > "$folder/run.log" 2>&1 || result=1
  grep -E '^(ERROR|FAIL)' "$folder/run.log" | head -20
  if [ $result -ne 0 ] || grep -q '^FAIL' "$folder/run.log" || ! grep -q '^PASS' "$folder/run.log"; then
    tail -3 "$folder/run.log"
    echo "gate $name: FAILED, log $folder/run.log"
    return 1
  fi
  echo "gate $name: $(grep '^PASS' "$folder/run.log" | head -1);" \
    "compile $(times_of "$folder/compile.time"); run $(times_of "$folder/run.time")"
}

# every unit's netlist alone, from X through rst_ni
if [ "$mode" != whole ]; then
  for unit in $units; do
    mkdir -p "$out/reset_$unit"
    python3 "$root/dv/gate/unit_reset.py" "$(netlist "$unit")" "$unit" "$out/reset_$unit/tb.v" ||
      { status=1; continue; }
    simulate "reset_$unit" -s tb_unit_reset "$out/reset_$unit/tb.v" "$(netlist "$unit")" \
      "${models[@]}" || status=1
  done
fi

if [ "$mode" != units ]; then
  # The top's netlist names each black box after its parameter set (an escaped
  # identifier such as \cmg_waiter$cmg_small.u_top...), while each unit's own job
  # names its module plainly, so the instances are renamed to the unit.
  rename=()
  for unit in $units; do
    rename+=(-e "s/\\\\$unit\\\$[^ ]* /$unit /g")
  done
  sed "${rename[@]}" "$(netlist $top)" > "$out/$top.v"
  files=("$out/$top.v")
  for unit in $units; do
    files+=("$(netlist "$unit")")
  done

  # every unit must be instanced under its own name and defined once
  defined=$(cat "${files[@]}" | sed -n 's/^module \([^ (]*\).*/\1/p' | sort)
  duplicates=$(echo "$defined" | uniq -d)
  if [ -n "$duplicates" ]; then
    echo "gate: modules defined in more than one netlist:" $duplicates
    exit 1
  fi
  for unit in $units; do
    grep -q "^ *$unit " "$out/$top.v" || { echo "gate: $top instances no $unit"; exit 1; }
    echo "$defined" | grep -qx "$unit" || { echo "gate: no module $unit in its netlist"; exit 1; }
  done
  for unit in $units; do
    if grep -q "^ *\\\\$unit\\\$" "$out/$top.v"; then
      echo "gate: instances of $unit left with a parameterized name"
      exit 1
    fi
  done

  # the cell models come after the testbench, so they take its timescale
  simulate whole -s tb_gate "$root/dv/gate/tb_gate.sv" "${files[@]}" "${models[@]}" || status=1
fi
exit $status
