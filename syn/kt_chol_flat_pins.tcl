# PIN SIDES
# The request enters on the left edge and the response leaves on the right
# edge, both at the height of the middle channel, where the load and
# response registers sit. Left to the pin placer, 559 response pins stood
# on the top edge above the channel between the first two upper cores and
# overfilled it.
set request_pins {}
set response_pins {}
foreach port [get_ports *] {
  set name [get_name $port]
  if { [string match req_* $name] } {
    lappend request_pins $name
  } elseif { [string match rsp_* $name] } {
    lappend response_pins $name
  }
}
set_io_pin_constraint -pin_names $request_pins -region left:300-600
set_io_pin_constraint -pin_names $response_pins -region right:300-600
