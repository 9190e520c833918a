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
  if { $name eq "req_ready" } {
    continue
  } elseif { [string match req_* $name] } {
    lappend request_pins $name
  } elseif { [string match rsp_* $name] } {
    lappend response_pins $name
  }
}
set_io_pin_constraint -pin_names $request_pins -region left:300-600
set_io_pin_constraint -pin_names $response_pins -region right:300-600

# The ready of the request comes from the spare and starving flags of every
# core through the core choice, so it leaves on the bottom edge below the
# middle of the engine rather than beside the far cores.
set_io_pin_constraint -pin_names req_ready -region bottom:650-700
