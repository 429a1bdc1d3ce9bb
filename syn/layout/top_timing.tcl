# Worst setup and hold paths of a saved stage at each corner, for example 5_1_grt

set stage 5_1_grt
if {[info exists ::env(TIMING_STAGE)] && $::env(TIMING_STAGE) ne ""} {
  set stage $::env(TIMING_STAGE)
}
set results $::env(RESULTS_DIR)

# Libraries of every corner
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# Design and constraints
read_db $results/$stage.odb
read_sdc $results/$stage.sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl

# Parasitics
# A stage before global route has no routes, so its wires are estimated from the placement.
if {[string match "5_*" $stage] || [string match "6_*" $stage]} {
  estimate_parasitics -global_routing
  puts "parasitics: global routes of $stage"
} else {
  estimate_parasitics -placement
  puts "parasitics: placement of $stage"
}

# Summary over both corners
puts "worst setup slack, all corners"
report_worst_slack -max -digits 3
puts "worst hold slack, all corners"
report_worst_slack -min -digits 3
puts "setup total negative slack"
report_tns -max -digits 3
puts "hold total negative slack"
report_tns -min -digits 3

# Worst hold at an output port by corner
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay min -to [all_outputs] -scene $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "output hold slack $corner none"
    continue
  }
  set path [lindex $paths 0]
  puts [format "output hold slack %s %.3f %s from %s" $corner [get_property $path slack] \
    [get_full_name [get_property $path endpoint]] [get_full_name [get_property $path startpoint]]]
  report_checks -path_delay min -to [all_outputs] -scenes $corner -group_path_count 1 \
    -fields {slew capacitance fanout} -format full_clock_expanded -digits 3
}

# Paths by corner
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    puts "=== corner $corner, [expr {$check eq "max" ? "setup" : "hold"}], worst endpoints"
    report_checks -path_delay $check -scenes $corner -group_path_count 10 -endpoint_path_count 1 \
      -format summary -digits 3
    puts "=== corner $corner, [expr {$check eq "max" ? "setup" : "hold"}], worst path"
    report_checks -path_delay $check -scenes $corner -group_path_count 1 \
      -fields {slew capacitance fanout} -format full_clock_expanded -digits 3
  }
}
