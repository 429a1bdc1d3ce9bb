# Synthesis of one top at one corner, with the reports that synth_summary.py reads

proc usage {message} {
  error "acf_synth.tcl: $message"
}

# Command line
set out ""
set top ""
set sdc ""
set reset rst_n
set filelists {}
set macro_files {}
set blackboxes {}
set libs {}
set lefs {}
set threads 1
if {[llength $argv] % 2} {
  usage "options come in pairs: $argv"
}
foreach {key value} $argv {
  switch -- $key {
    -out {set out $value}
    -top {set top $value}
    -sdc {set sdc $value}
    -reset {set reset $value}
    -filelist {lappend filelists $value}
    -macro {lappend macro_files $value}
    -blackbox {lappend blackboxes $value}
    -lib {lappend libs $value}
    -lef {lappend lefs $value}
    -threads {set threads $value}
    default {usage "unknown option $key"}
  }
}
foreach {name value} [list -out $out -top $top -sdc $sdc -filelist $filelists -lib $libs] {
  if {$value eq ""} {
    usage "$name is missing"
  }
}

# Sources of a -F list: one path a line, relative to the list, nested lists with -F
proc read_file_list {path} {
  set folder [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list [file join $folder $nested]]
    } elseif {[string match "-*" $line]} {
      error "acf_synth.tcl: $path holds an option this script does not take: $line"
    } else {
      lappend files [file join $folder $line]
    }
  }
  return $files
}

set sources $macro_files
foreach filelist $filelists {
  lappend sources {*}[read_file_list $filelist]
}
foreach source $sources {
  if {![file isfile $source]} {
    usage "source $source does not exist"
  }
}
file mkdir $out

# Libraries and the layout estimate
set_thread_count $threads
read_liberty {*}$libs
if {[llength $lefs]} {
  read_lef {*}$lefs
}

# Design
set read_options [list -top $top -empty_blackboxes]
foreach module $blackboxes {
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options {*}$sources

# Registers keep their polarity, so that equivalence checks can pair them. Read-buffer banks
# that no unit reads yet are kept, so that area and macro count follow the floorplan.
set_design_rules -same_polarity -keep_macros
set_reset_inputs $reset
read_sdc $sdc

synthesize -stages $out/stages -removed $out/removed_registers.txt

# Reports
report_results > $out/results.txt
report_checks -path_count 1 -format full -digits 3 > $out/critical_path.txt
report_checks -path_count 20 -format end -digits 3 > $out/endpoints.txt
report_checks -path_count 500000 -slack_max 6.25 -format end -digits 3 > $out/endpoints_by_unit.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage -flat > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_check_types -digits 3 > $out/design_rules.txt
report_self_check > $out/self_check.txt

# Flip-flops and macros, counted on the mapped netlist
set flops 0
foreach cell [all_registers -cells -edge_triggered] {
  if {![get_property $cell is_macro]} {
    incr flops
  }
}
set macros [get_cells -filter "is_macro == true" *]
set counts [open $out/counts.txt w]
puts $counts "flops $flops"
puts $counts "macros [llength $macros]"
foreach macro $macros {
  puts $counts "macro [get_full_name $macro] [get_property $macro ref_name]"
}
close $counts

write_netlist $out/$top.v
