# sta -no_init -no_splash -exit syn/sta_whole.tcl, with STA_LIBS, STA_NETLISTS, STA_TOP,
# STA_SDC, STA_UNITS and STA_REPORTS in the environment

# the platform's liberty has timing groups on output pins, which are ignored
suppress_msg 1212
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(STA_TOP)

# The SDC of the unit jobs gives the clock and the port delays at the top's own ports.
read_sdc $::env(STA_SDC)
set sta_recovery_removal_checks_enabled 0
set reports $::env(STA_REPORTS)

# unit instances and reset synchronizers, found by walking the glue
set unit_modules $::env(STA_UNITS)
set unit_of [dict create]
set synchronizers {}
proc walk {parent} {
  global unit_modules unit_of synchronizers
  set children [$parent child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      continue
    }
    set module [get_name [$child cell]]
    if {$module in $unit_modules} {
      dict set unit_of [get_full_name $child] $module
    } elseif {[string match {cmg_rst_sync[$]*} $module]} {
      lappend synchronizers $child
    } else {
      walk $child
    }
  }
  $children finish
}
walk [sta::top_instance]
if {[dict size $unit_of] == 0 || [llength $synchronizers] == 0} {
  error "no unit instance or no reset synchronizer found"
}

# The synchronized reset is one unbuffered gate driving every flop of the build
# until layout builds its tree, and the unit jobs see it as an ideal port. Its
# gate is cut here, and its paths are left to the unit jobs and to layout.
foreach synchronizer $synchronizers {
  set output [get_pins -of_objects $synchronizer -filter "direction == output"]
  foreach driver [sta::net_driver_pins [$output net]] {
    puts [format "reset %s %d" [get_full_name $driver] \
      [llength [sta::net_load_pins [$driver net]]]]
    set_disable_timing [$driver instance]
  }
}

# the unit instance that holds a pin, or glue
proc owner {pin} {
  global unit_of
  set instance [$pin instance]
  while {$instance ne "NULL"} {
    set name [get_full_name $instance]
    if {[dict exists $unit_of $name]} {
      return $name
    }
    set instance [$instance parent]
  }
  return glue
}

# one line per path: slack, start, end, and the units it passes in order
proc print_path {label path} {
  set passed {}
  foreach point [get_property $path points] {
    set here [owner [get_property $point pin]]
    if {[lindex $passed end] ne $here} {
      lappend passed $here
    }
  }
  puts [format "%s %.1f %s -> %s via %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [join $passed " > "]]
}

# whole build
set failing [find_timing_paths -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0.0]
puts [format "whole setup %.1f tns %.1f failing %d" [worst_slack -max] \
  [total_negative_slack -max] [llength $failing]]
foreach path [find_timing_paths -path_delay max -group_path_count 5 \
  -endpoint_path_count 1 -sort_by_slack] {
  print_path whole $path
}
report_checks -path_delay max -fields {fanout} -digits 1 > $reports/whole.rpt

# A path crosses units when it passes a port of a unit instance, which no job of
# make synth times whole. Every path through a load on the far side of a port
# from its driver does, so the slack of that load is the worst of its crossing
# paths, and the worst such load picks the worst crossing path.
proc crossing {label} {
  global unit_of reports
  set seen [dict create]
  set worst [dict create]
  set by_unit [dict create]
  foreach instance [dict keys $unit_of] {
    foreach port [get_pins -of_objects [get_cells $instance]] {
      set net [$port net]
      if {$net eq "NULL"} {
        continue
      }
      foreach driver [sta::net_driver_pins $net] {
        set key [get_full_name $driver]
        if {[dict exists $seen $key]} {
          continue
        }
        dict set seen $key 1
        set from [owner $driver]
        foreach load [sta::net_load_pins $net] {
          if {[sta::is_clock $load] || [owner $load] eq $from} {
            continue
          }
          set slack [get_property $load slack_max]
          if {$slack eq "INF"} {
            continue
          }
          if {![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0]} {
            dict set worst $key [list $slack $load]
          }
          foreach {side holder} [list out $from in [owner $load]] {
            if {$holder ne "glue"} {
              set unit "[dict get $unit_of $holder] $side"
              if {![dict exists $by_unit $unit] || $slack < [dict get $by_unit $unit]} {
                dict set by_unit $unit $slack
              }
            }
          }
        }
      }
    }
  }
  if {[dict size $worst] == 0} {
    error "no timed load across a unit port"
  }
  set nets [lsort -real -index 0 [dict values $worst]]
  set failing 0
  foreach net $nets {
    if {[lindex $net 0] < 0.0} {
      incr failing
    }
  }
  puts [format "%s setup %.1f whole %.1f nets %d failing %d" $label [lindex $nets 0 0] \
    [worst_slack -max] [llength $nets] $failing]

  # the worst crossing slack into and out of each unit
  foreach unit [lsort [dict keys $by_unit]] {
    puts [format "%s unit %s %.1f" $label $unit [dict get $by_unit $unit]]
  }

  # the worst crossing paths through the ten worst nets, each once
  set printed {}
  foreach net [lrange $nets 0 9] {
    set path [find_timing_paths -path_delay max -through [lindex $net 1] \
      -group_path_count 1 -endpoint_path_count 1]
    set ends [list [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    if {$ends ni $printed} {
      lappend printed $ends
      print_path $label $path
    }
  }
  report_checks -path_delay max -through [lindex $nets 0 1] -fields {fanout} -digits 1 \
    > $reports/$label.rpt
}
crossing crossing

# Again between registers only. unset_input_delay leaves the delays set with a
# reference pin in place, so the ports are cut instead, for this pass only.
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]
crossing internal
