# sta -no_init -no_splash -exit syn/synth_sta.tcl, with STA_LIBS, STA_NETLIST,
# STA_SDC and STA_MODULE in the environment
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_MODULE)
read_sdc $::env(STA_SDC)

# Resets are not buffered before placement, so only data pins are timed.
set sta_recovery_removal_checks_enabled 0

set module $::env(STA_MODULE)
set paths [find_timing_paths -path_delay max -group_path_count 10000 \
  -endpoint_path_count 1 -slack_max 0.0]
puts [format "timed %s setup %.1f tns %.1f failing %d" $module [worst_slack -max] \
  [total_negative_slack -max] [llength $paths]]

# ten worst endpoints, with the logic levels between start and end
set paths [find_timing_paths -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]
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
  set delay [expr {[get_property [lindex $points end] arrival] \
    - [get_property [lindex $points 0] arrival]}]
  puts [format "worst %s %.1f %.1f %d %s -> %s" $module [get_property $path slack] $delay \
    $levels [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# the worst path in full
report_checks -path_delay max -fields {fanout} -digits 1
