# The tree is built with a limit on its skew. Without one it reached its
# sinks between 224 and 543 ps at WC, the read clocks of the precoder line
# queue's macros first, so the port budgets counted from a macro clock pin
# about 300 ps ahead of most registers. The hold repair then inserted 15,084
# buffers, 18% of the unit's cells. CTS_ARGS replaces the flow's own arguments.
export CTS_ARGS = -max_skew 40

# The routed wires of the lane inputs into the fill skid buffer took about
# 21 ps of hold slack at the slow corner that the wires of global routing did
# not show, so the hold repair keeps 25 ps.
export HOLD_SLACK_MARGIN = 25

# Port budgets count from one register's clock pin in each corner, as in the
# scheduler. With one budget over both corners the inputs took about 100 ps
# of the setup slack at WC, which fell to +7.4 ps.
export PORT_BUDGET_PER_CORNER = 1
