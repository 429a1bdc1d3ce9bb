# SRAM macro placement for the units that hold the two-port macros

# The macros sit in a grid of three columns inside the core, all in R0, so their signal pins on
# the lower edge face the cells below. They stay clear of the die edges because acf_mem alone has
# some 14,600 pins and needs every edge for them. Rows are then cut with the halo, so the placer
# leaves room in front of the macro pins.

set macro_columns 3
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_width [expr {[$core dx] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]

set site_width 0.48
set row_height 3.78
foreach row [$block getRows] {
  set site [$row getSite]
  set site_width [expr {[$site getWidth] / double($dbu)}]
  set row_height [expr {[$site getHeight] / double($dbu)}]
  break
}

# Macros by instance name
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set macro_count [llength $macros]
if {$macro_count == 0} {
  return
}
set macro_rows [expr {($macro_count + $macro_columns - 1) / $macro_columns}]

set master [[lindex $macros 0 1] getMaster]
set macro_width [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]

# Equal gaps between macros and to the core edges
set gap_x [expr {($core_width - $macro_columns * $macro_width) / ($macro_columns + 1)}]
set gap_y [expr {($core_height - $macro_rows * $macro_height) / ($macro_rows + 1)}]
if {$gap_x < 40.0 || $gap_y < 40.0} {
  error "macro_placement.tcl: the core of ${core_width} by ${core_height} um is too small for\
    $macro_count macros in $macro_columns columns"
}

set index 0
foreach entry $macros {
  lassign $entry name inst
  set column [expr {$index % $macro_columns}]
  set row [expr {$index / $macro_columns}]
  set x [expr {$gap_x + $column * ($macro_width + $gap_x)}]
  set y [expr {$gap_y + $row * ($macro_height + $gap_y)}]
  set x [format %.3f [expr {$core_lx + round($x / $site_width) * $site_width}]]
  set y [format %.3f [expr {$core_ly + round($y / $row_height) * $row_height}]]
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
  puts "macro $name at $x $y R0"
  incr index
}

lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
cut_rows -halo_width_x $halo_x -halo_width_y $halo_y
