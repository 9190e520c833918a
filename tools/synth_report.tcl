lassign $argv top netlist sdc stat summary
set libs [lrange $argv 5 end]

foreach lib $libs { read_liberty $lib }
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc

# AREA FROM THE CELL REPORT
set area ""
set handle [open $stat r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {Chip area for module '\\?([^']+)': ([0-9.]+)} $line -> module value] && $module eq $top} {
    set area $value
  }
}
close $handle
if {$area eq ""} { error "no area for $top in $stat" }

# TIMING
report_checks -path_count 10
set wns [worst_slack -max]
set tns [total_negative_slack -max]
if {$wns eq "" || ![string is double -strict $wns]} { error "no timed path in $top" }

set handle [open $summary w]
puts $handle "top              $top"
puts $handle "cells            [llength [get_cells *]]"
puts $handle "area_um2         $area"
puts $handle "period_ps        [get_property [get_clocks clk] period]"
puts $handle "worst_slack_ps   [format %.1f $wns]"
puts $handle "total_neg_ps     [format %.1f $tns]"
close $handle
