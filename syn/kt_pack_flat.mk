# The clock tree reaches the read clock of the line buffer macros about
# 240 ps ahead of the FIFO registers that take their read data through one
# cell, and the routed wires of the lane inputs into the fill skid buffer take
# about 21 ps of hold slack at the slow corner that the wires of global routing
# do not show. The hold repair therefore keeps 40 ps.
export HOLD_SLACK_MARGIN = 40

# Port budgets count from one register's clock pin in each corner, as in the
# scheduler. With one budget over both corners the inputs took about 100 ps
# of the setup slack at WC, which fell to +7.4 ps.
export PORT_BUDGET_PER_CORNER = 1
