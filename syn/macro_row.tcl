# CORE AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]

# distance of the row from the bottom of the core
set row_y 0.0
if { [info exists ::env(MACRO_ROW_Y)] } {
  set row_y $::env(MACRO_ROW_Y)
}

# MACROS BY NAME
set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
if { [llength $macros] == 0 } {
  error "no macro to place"
}

# ROW
# The macros stand side by side in R0 with equal channels between them and
# at both ends of the row.
set width 0.0
foreach entry $macros {
  set width [expr {$width + [[[lindex $entry 1] getMaster] getWidth] / double($dbu)}]
}
set channel [expr {($core_ux - $core_lx - $width) / ([llength $macros] + 1)}]
if { $channel < 10.0 } {
  error "macro row leaves channels of [format %.1f $channel] um"
}
puts "macro row: [llength $macros] macros, channels of [format %.1f $channel] um"

set grid [expr {[[ord::get_db_tech] getManufacturingGrid] / double($dbu)}]
set x [expr {$core_lx + $channel}]
set y [expr {round(($core_ly + $row_y) / $grid) * $grid}]
foreach entry $macros {
  set inst [lindex $entry 1]
  place_macro -macro_name [lindex $entry 0] -location [list [expr {round($x / $grid) * $grid}] $y] \
    -orientation R0
  set x [expr {$x + [[$inst getMaster] getWidth] / double($dbu) + $channel}]
}
