lassign $argv top netlist sdc
set libs [lrange $argv 3 end]

foreach lib $libs { read_liberty $lib }
read_rtl -top $top $netlist
link_design -as_written $top
read_sdc $sdc

# FROM REGISTERS
report_checks -from [all_registers -clock_pins] -path_count 1

# FROM RAM MACROS
set macros [get_cells -quiet -filter "is_macro == true"]
if {[llength $macros] > 0} {
  report_checks -from $macros -path_count 1
}
