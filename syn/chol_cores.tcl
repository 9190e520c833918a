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
# middle: the channel between the two rows, where the X rows of every core
# meet; centre: the channel between the two cores left and right of the
# middle; side: the channel to the fifth core
set middle 90.0
set centre 40.0
set side 30.0
set width [expr {3 * $size_x + $centre + $side}]
set height [expr {2 * $size_y + $middle}]
set x0 [expr {$core_lx + ($core_ux - $core_lx - $width) / 2.0}]
set y0 [expr {$core_ly + ($core_uy - $core_ly - $height) / 2.0}]
if { $x0 < $core_lx + 10.0 || $y0 < $core_ly + 10.0 } {
  error "the cores do not fit the core area with their channels"
}

# PLACEMENT
# The core keeps its context pins at the left end of its bottom edge (R0).
# The four cores around the centre are mirrored so that these corners meet
# there, and the fifth stands right of the upper row with its corner on the
# middle channel. Every core then has its X pins on the middle channel and
# its A' pins on the outer edge of its row.
set x_left [expr {$x0}]
set x_right [expr {$x0 + $size_x + $centre}]
set x_fifth [expr {$x_right + $size_x + $side}]
set y_lower [expr {$y0}]
set y_upper [expr {$y0 + $size_y + $middle}]
set slots [list \
  [list $x_left $y_upper MY] \
  [list $x_right $y_upper R0] \
  [list $x_left $y_lower R180] \
  [list $x_right $y_lower MX] \
  [list $x_fifth $y_upper R0]]

foreach entry $cores slot $slots {
  lassign $slot x y orient
  set x [expr {round($x / $grid) * $grid}]
  set y [expr {round($y / $grid) * $grid}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orient
}
puts "cores: [llength $cores] macros of [format %.1f $size_x] x [format %.1f $size_y] um in two rows"
