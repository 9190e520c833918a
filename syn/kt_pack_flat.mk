# The clock tree reaches the read clock of the line buffer macros about
# 240 ps ahead of the FIFO registers that take their read data through one
# cell, and the routed wires of the lane inputs into the fill skid buffer take
# about 21 ps of hold slack at the slow corner that the wires of global routing
# do not show. The hold repair therefore keeps 40 ps.
export HOLD_SLACK_MARGIN = 40
