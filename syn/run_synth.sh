#!/usr/bin/env bash
# syn/run_synth.sh <top module> [noabc|abc]
# Runs the stock flow to the first floorplan step and writes the timing
# report to $SYN_WORK/<top module>/<variant>/timing.rpt, SYN_WORK being
# build/syn unless set. SYNTH_PRESET=<preset of cmg_pkg> sets the unit's Cfg
# parameter, and the variant is then named <variant>_<preset>.
set -euo pipefail

block=${1:?usage: syn/run_synth.sh <top module> [noabc|abc]}
variant=${2:-noabc}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at the flow directory of OpenROAD-flow-scripts}"

case $variant in
  noabc) synth_args=-noabc ;;
  abc) synth_args= ;;
  *) echo "unknown variant $variant" >&2; exit 1 ;;
esac

# yosys abc hangs on a long TMPDIR
export TMPDIR=/tmp

work=${SYN_WORK:-$root/build/syn}/$block
preset=${SYNTH_PRESET:+Cfg cmg_pkg::$SYNTH_PRESET}
variant=$variant${SYNTH_PRESET:+_$SYNTH_PRESET}
export RESULTS=$work/results/asap7/$block/$variant
report=$work/$variant
mkdir -p "$report"

flow=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$root/syn/orfs/config.mk"
  DESIGN_NAME="$block"
  WORK_HOME="$work"
  FLOW_VARIANT="$variant"
  SYNTH_ARGS="$synth_args"
  VERILOG_TOP_PARAMS="$preset"
  NUM_CORES=2)

# synthesis and floorplan; the do- target keeps an RTL edit during the run from
# starting synthesis again
"${flow[@]}" synth
"${flow[@]}" do-2_1_floorplan

# timing at both corners
export WC_LIBS=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
export BC_LIBS=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
test -n "$WC_LIBS" && test -n "$BC_LIBS"

cat > "$report/timing.tcl" <<'TCL'
define_corners WC BC
foreach lib $::env(WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIBS) { read_liberty -corner BC $lib }
read_db $::env(RESULTS)/2_1_floorplan.odb
read_sdc $::env(RESULTS)/1_synth.sdc

# The reset net is not buffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# path groups, in which the RAM macros count as registers
set inputs [all_inputs -no_clocks]
set launch [all_registers -clock_pins]
set capture [all_registers -data_pins]
group_path -name in2out -from $inputs -to [all_outputs]
group_path -name in2reg -from $inputs -to $capture
group_path -name reg2out -from $launch -to [all_outputs]
group_path -name reg2reg -from $launch -to $capture

puts "cells [llength [get_cells *]]"
puts "macros [llength [get_cells -filter {ref_name =~ fake*}]]"
report_design_area
puts "\nsetup slack at WC"
report_checks -path_delay max -scenes WC -format slack_only
puts "hold slack at BC"
report_checks -path_delay min -scenes BC -format slack_only
report_tns

proc report_worst {count args} {
  puts [format "\n%9s %8s %6s  %s" slack delay levels "start -> end"]
  set paths [find_timing_paths -path_delay max -scenes WC -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  foreach path $paths {
    set points [get_property $path points]
    set levels 0
    foreach point $points {
      set pin [get_property $point pin]
      if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
        incr levels
      }
    }
    if {![get_property [get_property $path startpoint] is_port]} {
      incr levels -1
    }
    set delay [expr {[get_property [lindex $points end] arrival] - [get_property [lindex $points 0] arrival]}]
    puts [format "%9.1f %8.1f %6d  %s -> %s" [get_property $path slack] $delay $levels \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# ten worst endpoints overall, then per group
report_worst 10
foreach group {reg2reg in2reg reg2out in2out} {
  puts "\ngroup $group"
  report_worst 10 -path_group $group
}

# worst path of each group in full
foreach group {reg2reg in2reg reg2out in2out} {
  report_checks -path_delay max -scenes WC -path_group $group -fields {fanout} -digits 1
}
TCL
openroad -no_init -no_splash -exit -threads 2 "$report/timing.tcl" 2>&1 \
  | grep -v -e STA-1212 -e STA-1111 | tee "$report/timing.rpt"

# synthesis summary, the last cell count being the whole hierarchy
stat=$work/reports/asap7/$block/$variant/synth_stat.txt
{
  echo
  echo "yosys cells $(awk '$NF == "cells" {n = $1} END {print n}' "$stat")"
  grep "Chip area for top module\|Chip area for module '.$block'" "$stat" | tail -1
} | tee -a "$report/timing.rpt"
