#!/usr/bin/env bash
# usage: dv/gate/run.sh <synth folder of cmg_small> [units|whole|node|all|rtl] [output folder],
# e.g. build/synth/cmg_small from make synth, with results in <synth folder>/gate unless
# given. units takes each unit's netlist alone from X through reset, whole runs tb_gate
# on the top's netlist with every unit's, and all (the default) does both. node runs
# tb_gate with the netlists of one tile node and one slice node and the other units at
# Yosys word level. rtl runs tb_gate on the RTL in Verilator, which checks the bench
# but no X.
set -euo pipefail

usage="usage: dv/gate/run.sh <synth folder of cmg_small> [units|whole|node|all|rtl] [output folder]"
synth=$(mkdir -p "${1:?$usage}" && cd "$1" && pwd)
mode=${2:-all}
case $mode in
  units | whole | node | all | rtl) ;;
  *) echo "$usage"; exit 1 ;;
esac
out=$(mkdir -p "${3:-$synth/gate}" && cd "${3:-$synth/gate}" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)
top=cmg_small
preset=CmgCfgSmall

if [ "$mode" = rtl ]; then
  folder=$out/rtl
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

# Icarus is stopped at 8 GB and after an hour per step, and at 10 GB and after
# four hours in node mode.
if [ "$mode" = node ]; then
  ulimit -v "${GATE_MEMORY_KB:-10000000}"
  limit=${GATE_SECONDS:-14400}
else
  ulimit -v "${GATE_MEMORY_KB:-8000000}"
  limit=${GATE_SECONDS:-3600}
fi

netlist() {
  echo "$synth/$1/results/asap7/$1/synth/1_2_yosys.v"
}

# the units that synth.sh made black boxes in the job of the top
test -f "$synth/blackbox_units.tcl" || { echo "gate: no $synth/blackbox_units.tcl"; exit 1; }
units=$(awk '$1 == "blackbox" {print $2}' "$synth/blackbox_units.tcl")
test -n "$units" || { echo "gate: no units in $synth/blackbox_units.tcl"; exit 1; }
needed=$units
[ "$mode" = units ] || needed="$top $units"
if [ "$mode" = node ]; then
  needed="$top cmg_tile_agent cmg_noc_router cmg_qlock_home cmg_range_home cmg_amo_unit
          cmg_waiter cmg_barrier"
fi
for module in $needed; do
  test -s "$(netlist "$module")" || { echo "gate: missing netlist $(netlist "$module")"; exit 1; }
done

models=("$cells"/*RVT*.v "$cells/empty.v" "$root/dv/macros/fakeregfile_128x64.sv")
status=0
compile_flags=()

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
    iverilog "${compile_flags[@]}" -g2012 -o "$folder/sim.vvp" "$@" > "$folder/compile.log" 2>&1; then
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
if [ "$mode" = units ] || [ "$mode" = all ]; then
  for unit in $units; do
    mkdir -p "$out/reset_$unit"
    python3 "$root/dv/gate/unit_reset.py" "$(netlist "$unit")" "$unit" "$out/reset_$unit/tb.v" ||
      { status=1; continue; }
    simulate "reset_$unit" -s tb_unit_reset "$out/reset_$unit/tb.v" "$(netlist "$unit")" \
      "${models[@]}" || status=1
  done
fi

if [ "$mode" = whole ] || [ "$mode" = all ]; then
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

if [ "$mode" = node ]; then
  # The tile node on node 9 and the slice node on node 5, which tb_gate counts.
  # Their units keep the netlists of make synth, and so does the glue of the top
  # (every NI, the slice glue and the synchronizers). Every other unit instance is
  # the unit's RTL as Yosys elaborates it (proc, no techmap), renamed <unit>_rtl.
  tile_node=9
  slice_node=5
  grep -q "localparam int TileB = $tile_node;" "$root/dv/gate/tb_gate.sv" ||
    { echo "gate node: tb_gate's TileB is not on node $tile_node"; exit 1; }
  gates="u_top.gen_node[$tile_node].u_tile_agent u_top.gen_node[$tile_node].u_router
         u_top.gen_node[$slice_node].u_router u_top.gen_node[$slice_node].gen_slice.u_slice"
  folder=$out/node
  mkdir -p "$folder/words"
  stub=$folder/words/fakeregfile_128x64_stub.v
  printf '%s\n' "module fakeregfile_128x64 (input rclk, input wclk, input ren_in, input wen_in," \
    "  input [6:0] raddr_in, input [6:0] waddr_in, input [63:0] wdata_in," \
    "  input [63:0] wmask_in, output [63:0] rdata_out);" "endmodule" > "$stub"
  words=()
  for unit in $units; do
    word=$folder/words/${unit}_rtl.v
    script="read_verilog -lib $stub"
    script+="; read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --top $unit"
    script+=" -G Cfg=cmg_pkg::$preset -f rtl/cmg.f"
    script+="; setattr -unset init; hierarchy -check -top $unit; proc; flatten; bwmuxmap"
    script+="; opt_clean; rename $unit ${unit}_rtl; write_verilog -noattr $word"
    if ! (cd "$root" && yosys -q -l "$folder/words/$unit.log" -p "$script") > /dev/null 2>&1; then
      tail -20 "$folder/words/$unit.log"
      echo "gate node: Yosys failed on $unit, log $folder/words/$unit.log"
      exit 1
    fi
    words+=("$word")
  done

  gate_netlists=()
  for module in $needed; do
    [ "$module" = "$top" ] || gate_netlists+=("$(netlist "$module")")
  done
  # shellcheck disable=SC2086
  if ! python3 "$root/dv/gate/node_netlist.py" "$(netlist $top)" "$folder/$top.v" \
    --units $units --gates $gates --netlists "${gate_netlists[@]}" "${words[@]}" \
    > "$folder/binding.txt" 2>&1; then
    cat "$folder/binding.txt"
    echo "gate node: binding FAILED"
    exit 1
  fi
  grep -v '_rtl ' "$folder/binding.txt"

  # Icarus's nodangle pass merges the word-level units' clock events and unlinks
  # each merged one from the clock net by walking the net, whose length grows with
  # the flops in gates. With the tile node alone in gates it took 20 of the 26
  # minutes of the compile. The compiler runs here from a copy of its tool folder
  # whose vvp target leaves the pass out, which only costs memory.
  base=$(iverilog-vpi --install-dir)
  mkdir -p "$folder/ivl"
  for file in "$base"/*; do
    [ "$(basename "$file")" = vvp.conf ] || ln -sfn "$file" "$folder/ivl/"
  done
  grep -v '^functor:nodangle$' "$base/vvp.conf" > "$folder/ivl/vvp.conf"
  compile_flags=(-B "$folder/ivl")
  simulate node -s tb_gate "$root/dv/gate/tb_gate.sv" "$folder/$top.v" "${gate_netlists[@]}" \
    "${words[@]}" "${models[@]}" || status=1
fi
exit $status
