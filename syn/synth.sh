#!/usr/bin/env bash
# usage: syn/synth.sh <top module> <work folder>, summary in <work folder>/<top>/summary.txt
set -euo pipefail

top=${1:?usage: syn/synth.sh <top module> <work folder>}
work=$(mkdir -p "${2:?usage: syn/synth.sh <top module> <work folder>}" && cd "$2" && pwd)/$top
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the flow directory of OpenROAD-flow-scripts}"
jobs=${SYNTH_JOBS:-2}

# Every yosys and OpenSTA job is stopped at 12 GB.
ulimit -v 12000000

# yosys abc hangs on a long TMPDIR
export TMPDIR=/tmp

# The units of a whole build are synthesized as jobs of their own, with the build's
# preset, and are black boxes in the job of the top, which keeps the glue, the NIs
# and the slice dispatch. slang cannot black-box a module with type parameters, so
# the units are turned into black boxes after elaboration.
case $top in
  cmg_small) preset=CmgCfgSmall ;;
  cmg_large) preset=CmgCfgLarge ;;
  *) preset= ;;
esac
units=
if [ -n "$preset" ]; then
  units="cmg_range_home cmg_waiter cmg_barrier cmg_tile_agent cmg_noc_router cmg_amo_unit
         cmg_qlock_home cmg_csr cmg_recovery_log cmg_chi_port_top"
fi
units=$(echo $units)

rm -rf "$work"
mkdir -p "$work"
for unit in $units; do
  echo "blackbox $unit $unit\$*"
done > "$work/blackbox_units.tcl"

# One job: synthesis up to the netlist, then OpenSTA at the slow corner with the
# port budgets of the SDC. Slang instance caching gives identical instances one
# body, and every module is kept, so each distinct module and parameter set is
# mapped once. The ABC area script maps in one pass, because the speed script's
# five rounds had not finished cmg_waiter after 68 minutes.
synth_job() {
  local module=$1 blackboxes params=
  local folder=$work/$module
  if [ "$module" = "$top" ]; then
    blackboxes=$work/blackbox_units.tcl
  else
    blackboxes=
    params="Cfg cmg_pkg::$preset"
  fi
  local flow=(make -f "$FLOW_HOME/Makefile" --no-print-directory
    DESIGN_CONFIG="$root/syn/orfs/config.mk"
    DESIGN_NAME="$module"
    WORK_HOME="$folder"
    FLOW_VARIANT=synth
    SYNTH_ARGS=-noabc
    ABC_AREA=1
    SYNTH_SLANG_ARGS=--disable-instance-caching=false
    SYNTH_MINIMUM_KEEP_SIZE=0
    SYNTH_CANONICALIZE_TCL="$blackboxes"
    VERILOG_TOP_PARAMS="$params"
    NUM_CORES=1)
  local results=$folder/results/asap7/$module/synth
  mkdir -p "$folder"
  local start=$SECONDS
  if ! (cd "$folder" && "${flow[@]}" "$results/1_2_yosys.v") > "$folder/synth.log" 2>&1; then
    tail -20 "$folder/synth.log"
    echo "synth $module: FAILED, log $folder/synth.log"
    return 1
  fi
  if ! STA_LIBS=$(cd "$folder" && "${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p') \
    STA_NETLIST=$results/1_2_yosys.v STA_SDC=$root/syn/orfs/constraints.sdc STA_MODULE=$module \
    sta -no_init -no_splash -exit "$root/syn/synth_sta.tcl" > "$folder/timing.rpt" 2>&1; then
    tail -20 "$folder/timing.rpt"
    echo "timing $module: FAILED, log $folder/timing.rpt"
    return 1
  fi
  echo "synth $module: done in $((SECONDS - start)) s"
}
export -f synth_job
export top units preset work root

# the largest units first, so that the jobs end together
status=0
printf '%s\n' $units "$top" | xargs -P "$jobs" -I{} bash -c 'synth_job {}' || status=1

# cells of every module and of the whole, and the worst setup slack
args=("$top" "$work/$top")
for unit in $units; do
  args+=("$work/$unit")
done
python3 "$root/syn/synth_summary.py" "${args[@]}" | tee "$work/summary.txt" || status=1
exit $status
