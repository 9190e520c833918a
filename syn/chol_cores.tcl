# CORE AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set grid [expr {[[ord::get_db_tech] getManufacturingGrid] / double($dbu)}]

# CORES BY NAME
set cores {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend cores [list [$inst getName] $inst]
  }
}
set cores [lsort -dictionary -index 0 $cores]
if { [llength $cores] != 5 } {
  error "expected 5 core macros, found [llength $cores]"
}
set master [[lindex $cores 0 1] getMaster]
set size_x [expr {[$master getWidth] / double($dbu)}]
set size_y [expr {[$master getHeight] / double($dbu)}]

# CHANNELS
# middle: the channel between the two rows; column: the channels between
# the cores of one row
set middle 100.0
set column 60.0
set pitch [expr {$size_x + $column}]
set height [expr {2 * $size_y + $middle}]
set centre_x [expr {($core_lx + $core_ux) / 2.0}]
set y0 [expr {$core_ly + ($core_uy - $core_ly - $height) / 2.0}]
set x_upper [expr {$centre_x - $size_x / 2.0 - $pitch}]
set x_lower [expr {$centre_x - $pitch / 2.0 - $size_x / 2.0}]
if { $x_upper < $core_lx + 10.0 || $y0 < $core_ly + 10.0 } {
  error "the cores do not fit the core area with their channels"
}

# PLACEMENT
# The core has its context pins in the middle of its bottom edge, its A'
# pins along its top edge and its X pins along its left edge (R0). Three
# cores stand in the upper row in R0 and two in the lower row mirrored in y
# (MX), so that every context pin faces the middle channel and the A' pins
# face the top and bottom of the die.
set y_lower $y0
set y_upper [expr {$y0 + $size_y + $middle}]
set slots [list \
  [list [expr {$x_upper}] $y_upper R0] \
  [list [expr {$x_upper + $pitch}] $y_upper R0] \
  [list [expr {$x_upper + 2 * $pitch}] $y_upper R0] \
  [list [expr {$x_lower}] $y_lower MX] \
  [list [expr {$x_lower + $pitch}] $y_lower MX]]

foreach entry $cores slot $slots {
  lassign $slot x y orient
  set x [expr {round($x / $grid) * $grid}]
  set y [expr {round($y / $grid) * $grid}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orient
}
puts "cores: [llength $cores] macros of [format %.1f $size_x] x [format %.1f $size_y] um in two rows"
