#!/usr/bin/env bash
# usage: syn/orfs/run_pnr.sh <work folder> <module> [top parameter as name=value ...]
set -euo pipefail

usage="usage: syn/orfs/run_pnr.sh <work folder> <module> [name=value ...]"
work=$(mkdir -p "${1:?$usage}" && cd "$1" && pwd)
unit=${2:?$usage}
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the flow directory of OpenROAD-flow-scripts}"

# yosys abc hangs on a long TMPDIR
export TMPDIR=/tmp

params=()
for pair in "$@"; do
  params+=("${pair%%=*}" "${pair#*=}")
done

flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/orfs/config.mk"
  DESIGN_NAME="$unit"
  WORK_HOME="$work"
  FLOW_VARIANT=pnr
  VERILOG_TOP_PARAMS="${params[*]}"
  NUM_CORES="${NUM_CORES:-3}")

# a unit with many ports for its cells needs a lower utilization to fit its pins
if [ -n "${PNR_UTILIZATION:-}" ]; then
  flow+=(CORE_UTILIZATION="$PNR_UTILIZATION")
fi

# The flow does not track a change of its variables, so every run starts from
# synthesis.
cd "$work"
rm -rf results/asap7/"$unit"/pnr logs/asap7/"$unit"/pnr reports/asap7/"$unit"/pnr \
  objects/asap7/"$unit"/pnr unit.txt flow.log signoff.rpt
echo "$unit $*" > unit.txt
flow_failed() {
  tail -30 flow.log
  echo "pnr $unit: flow FAILED, log $work/flow.log"
  exit 1
}
# With PNR_ROUTE_LOCK set to a file, the flow runs to global route, then holds an
# flock on that file through detailed routing to the end, so that layouts started
# side by side take the machine's memory for their detailed routes one at a time.
if [ -n "${PNR_ROUTE_LOCK:-}" ]; then
  "${flow[@]}" grt > flow.log 2>&1 || flow_failed
  echo "pnr $unit: global route done, waiting for $PNR_ROUTE_LOCK" >> flow.log
  flock "$PNR_ROUTE_LOCK" "${flow[@]}" finish >> flow.log 2>&1 || flow_failed
else
  "${flow[@]}" finish > flow.log 2>&1 || flow_failed
fi

# timing of the routed design at each corner, and unrouted nets
export WC_LIBS=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
export BC_LIBS=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
export RESULTS=$work/results/asap7/$unit/pnr
test -n "$WC_LIBS" && test -n "$BC_LIBS"
openroad -no_init -no_splash -exit -threads "${NUM_CORES:-3}" "$root/syn/orfs/pnr_sta.tcl" \
  > signoff.rpt 2>&1 || {
  tail -20 signoff.rpt
  echo "pnr $unit: timing FAILED, log $work/signoff.rpt"
  exit 1
}
echo "pnr $unit: done in $work"
