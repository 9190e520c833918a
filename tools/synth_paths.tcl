lassign $argv top netlist sdc
set libs [lrange $argv 3 end]

foreach lib $libs { read_liberty $lib }
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc

# FROM REGISTERS
puts "Section from_registers"
report_checks -from [all_registers -clock_pins] -path_count 1

# FROM RAM MACROS
set macros [get_cells -quiet -filter "is_macro == true"]
if {[llength $macros] > 0} {
  puts "Section from_macros"
  report_checks -from $macros -path_count 1
}

# WORST ENDPOINT PER UNIT
# Endpoints are grouped by the instance of the top that their cell name begins
# with, in a flat netlist or a hierarchical one. A generate block of the top
# (g_*) is split into its instances, registers of the top itself count as the
# top and output ports as ports. Logic cells lose their hierarchy in the flat
# netlist, so an instance that holds no register or macro has no endpoint and
# no group of its own.
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach cell $macros {
  set endpoints [concat $endpoints [get_pins -of_objects $cell -filter "direction == input"]]
}
foreach pin $endpoints {
  set parts [split [regsub {/[^/]*$} [get_full_name $pin] {}] ./]
  if {[$pin is_top_level_port]} {
    set unit ports
  } elseif {[llength $parts] > 2 && [string match g_* [lindex $parts 0]]} {
    set unit [join [lrange $parts 0 1] .]
  } elseif {[llength $parts] > 1} {
    set unit [lindex $parts 0]
  } else {
    set unit $top
  }
  incr unit_count($unit)

  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} { continue }
  incr unit_timed($unit)
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
    set unit_pin($unit) $pin
  }
}
if {[array size unit_slack] == 0} { error "no timed endpoint in $top" }

# One path to the worst endpoint of each unit, behind a line that the parser
# checks against the path's own endpoint and slack.
puts "Section units"
foreach unit [lsort [array names unit_count]] {
  if {![info exists unit_slack($unit)]} {
    puts [format "Unit %s endpoints %d timed 0" $unit $unit_count($unit)]
    continue
  }
  puts [format "Unit %s endpoints %d timed %d slack %.4f pin %s" $unit $unit_count($unit) \
    $unit_timed($unit) $unit_slack($unit) [get_full_name $unit_pin($unit)]]
  report_checks -to $unit_pin($unit) -path_count 1
}
puts "Section end"
