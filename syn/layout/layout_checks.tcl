# Figures for the layout table, written after global route and again after the final report

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Nets with two or more pins and no wire
set routed_nets 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend open_nets [$net getName]
  } else {
    incr routed_nets
  }
}

# Cells and area, fill cells left out
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
set core [$block getCoreArea]
set die_width [expr {double([$die dx]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# A run that stopped after global route has no detailed wires at all.
if {$routed_nets == 0} {
  set stage global_route
  set report $::env(REPORTS_DIR)/5_layout_checks.rpt
} else {
  set stage final
  set report $::env(REPORTS_DIR)/6_layout_checks.rpt
}

set out [open $report w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "stage $stage"
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack %s %.3f" $corner [worst_slack -max -scene $corner]]
  puts $out [format "hold_slack %s %.3f" $corner [worst_slack -min -scene $corner]]
}

# Worst hold check at an output port. A unit with no timed output writes no line, which the table
# refuses.
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay min -to [all_outputs] -scene $corner -group_path_count 1 \
    -sort_by_slack]
  foreach path $paths {
    puts $out [format "output_hold_slack %s %.3f %s" $corner [get_property $path slack] \
      [get_full_name [get_property $path endpoint]]]
  }
}
puts $out "nets_routed $routed_nets"
puts $out "nets_unrouted [llength $open_nets]"
if {$stage eq "final"} {
  foreach name [lrange $open_nets 0 19] {
    puts $out "unrouted $name"
  }
}
puts $out "cells $cells"
puts $out [format "cell_area_um2 %.1f" $cell_area]
puts $out [format "die_um %.2f %.2f" $die_width $die_height]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "utilization %.4f" [expr {$cell_area / $core_area}]]
close $out
