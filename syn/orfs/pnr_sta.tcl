# openroad -exit syn/orfs/pnr_sta.tcl, with WC_LIBS, BC_LIBS and RESULTS in the environment
define_corners WC BC
foreach lib $::env(WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIBS) { read_liberty -corner BC $lib }
read_db $::env(RESULTS)/6_final.odb
read_sdc $::env(RESULTS)/6_final.sdc
set_propagated_clock [all_clocks]

# The flow extracts one RC corner, which both library corners use.
read_spef $::env(RESULTS)/6_final.spef

# cells and area, fill, decap and tap cells left out
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts [format "cells %d" $cells]
puts [format "macros %d" $macros]
puts [format "area %.1f" $area]

# a net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "  no wire on [$net getName]"
  }
}
puts [format "unrouted %d" $unrouted]

# RAM macros placed, every input pin on a net, and no logic cell in a halo.
# The halo is MACRO_PLACE_HALO of config.mk.
set halo [expr {round(2.0 * $dbu)}]
set unplaced 0
set open_inputs 0
set rings {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {[$inst getPlacementStatus] in {NONE UNPLACED}} {
    incr unplaced
    puts "  unplaced [$inst getName]"
  }
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND} || [$mterm getIoType] ne "INPUT"} {
      continue
    }
    if {[$iterm getNet] eq "NULL"} {
      incr open_inputs
      puts "  open input [$inst getName]/[$mterm getName]"
    }
  }
  set box [$inst getBBox]
  lappend rings [list [expr {[$box xMin] - $halo}] [expr {[$box yMin] - $halo}] \
    [expr {[$box xMax] + $halo}] [expr {[$box yMax] + $halo}]]
}
set in_halo 0
if {[llength $rings] > 0} {
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock] || [regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
      continue
    }
    set box [$inst getBBox]
    foreach ring $rings {
      lassign $ring x0 y0 x1 y1
      if {[$box xMax] > $x0 && [$box xMin] < $x1 && [$box yMax] > $y0 && [$box yMin] < $y1} {
        incr in_halo
        puts "  in a halo [$inst getName]"
        break
      }
    }
  }
}
puts [format "unplaced_macros %d" $unplaced]
puts [format "open_macro_inputs %d" $open_inputs]
puts [format "cells_in_halos %d" $in_halo]

# worst slack and failing endpoints per corner. A search frees the paths of
# the one before, so each path is read before the next search.
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set worst [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
      -sort_by_slack]
    if {[llength $worst] == 0} {
      error "no $check path at $corner"
    }
    set path [lindex $worst 0]
    set line [format "%s %s %.1f" $check $corner [get_property $path slack]]
    set ends [format "%s -> %s" [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    set failing [llength [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0.0]]
    puts "$line failing $failing $ends"
  }
}

# worst setup path at WC and worst hold path at BC in full
report_checks -path_delay max -scenes WC -fields {fanout} -digits 1
report_checks -path_delay min -scenes BC -fields {fanout} -digits 1
