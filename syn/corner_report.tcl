# CORNER FIGURES
# The flow's own metrics give the worst slack over both corners, so each
# corner is reported here on the extracted parasitics of the final layout.
set corner_file [open $::env(REPORTS_DIR)/6_corners.txt w]

foreach corner $::env(CORNERS) {
  puts $corner_file "setup_ws_$corner [worst_slack -max -corner $corner]"
  puts $corner_file "setup_tns_$corner [total_negative_slack -max -corner $corner]"
  puts $corner_file "hold_ws_$corner [worst_slack -min -corner $corner]"
  puts $corner_file "hold_tns_$corner [total_negative_slack -min -corner $corner]"
}

# ROUTED NETS
# A signal net with two or more pins and no wire is left open.
set open_nets 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $corner_file "signal_nets $signal_nets"
puts $corner_file "open_nets $open_nets"
close $corner_file

# WORST PATHS
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -fields {fanout} \
    > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -fields {fanout} \
    > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}
