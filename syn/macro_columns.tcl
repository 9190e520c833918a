# CORE AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# vertical space between macros of one column
set gap 1.0
if { [info exists ::env(MACRO_COLUMN_GAP)] } {
  set gap $::env(MACRO_COLUMN_GAP)
}

# MACROS BY RAM
# Tiles of one RAM wrapper stay next to each other, in the order of their
# row and column.
proc tile_key { name } {
  set key {}
  foreach {match index} [regexp -all -inline {g_(?:row|column)\\?\[(\d+)\\?\]} $name] {
    lappend key [format %04d $index]
  }
  return $key
}

set macros {}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  regsub {\.g_macros\..*$} $name {} ram
  lappend macros [list $ram [tile_key $name] $name $inst]
}
set macros [lsort -index 1 $macros]
set macros [lsort -index 0 $macros]

# PIN SIDE
# A master whose signal pins lie in its left half faces left in R0.
proc pins_left { master } {
  set sum 0.0
  set count 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ne "SIGNAL" } {
      continue
    }
    set box [$mterm getBBox]
    set sum [expr {$sum + ([$box xMin] + [$box xMax]) / 2.0}]
    incr count
  }
  return [expr {$count == 0 || $sum / $count < [$master getWidth] / 2.0}]
}

# COLUMN SIZE
set width 0.0
set height 0.0
foreach entry $macros {
  set master [[lindex $entry 3] getMaster]
  set width [expr {max($width, [$master getWidth] / double($dbu))}]
  set height [expr {max($height, [$master getHeight] / double($dbu))}]
}
set per_column [expr {int(($core_uy - $core_ly + $gap) / ($height + $gap))}]
set columns [expr {int(ceil([llength $macros] / double($per_column)))}]
set channels [expr {($columns + 1) / 2}]
set channel [expr {($core_ux - $core_lx - 2 * $channels * $width) / $channels}]
if { $channel < 10.0 } {
  error "macro columns leave channels of [format %.1f $channel] um"
}
set column_height [expr {$per_column * ($height + $gap) - $gap}]
set y0 [expr {$core_ly + ($core_uy - $core_ly - $column_height) / 2.0}]
puts "macro columns: [llength $macros] macros, $columns columns of $per_column,\
  $channels channels of [format %.1f $channel] um"

# PLACEMENT
# Every pin edge faces a channel of standard cells. Column 2k stands left of
# channel k with its pins to the right and column 2k + 1 right of it with
# its pins to the left, so the columns of neighbouring channels stand back
# to back. Locations are snapped to the manufacturing grid.
set grid [expr {[[ord::get_db_tech] getManufacturingGrid] / double($dbu)}]
set index 0
foreach entry $macros {
  set inst [lindex $entry 3]
  set master [$inst getMaster]
  set column [expr {$index / $per_column}]
  set slot [expr {$index % $per_column}]
  set unit [expr {$column / 2}]
  set unit_x [expr {$core_lx + $unit * (2 * $width + $channel)}]
  if { $column % 2 == 0 } {
    set x [expr {$unit_x + $width - [$master getWidth] / double($dbu)}]
    set faces_right 1
  } else {
    set x [expr {$unit_x + $width + $channel}]
    set faces_right 0
  }
  set y [expr {$y0 + $slot * ($height + $gap)}]
  set left [pins_left $master]
  if { $faces_right == $left } {
    set orient MY
  } else {
    set orient R0
  }
  set x [expr {round($x / $grid) * $grid}]
  set y [expr {round($y / $grid) * $grid}]
  place_macro -macro_name [lindex $entry 2] -location [list $x $y] -orientation $orient
  incr index
}
