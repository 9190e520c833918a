# The tree is built with a limit on its skew, because the tree without one
# reached its 23,762 sinks between 313 and 598 ps at WC, and the hold repair
# then padded the 1,044 input paths into the channel tap's beat stage (worst
# -331.5 ps) with 19,045 buffers. CTS_ARGS replaces the flow's own arguments.
export CTS_ARGS = -max_skew 40

# Port budgets count from one register's clock pin in each corner, as in the
# scheduler, because the earliest arrival over both corners comes from BC.
export PORT_BUDGET_PER_CORNER = 1

# The write registers of the X slot RAMs reach the macros' write data through
# one inverter, and with these settings they met hold at BC by only 1.8 ps
# after routing. The hold repair therefore keeps 20 ps.
export HOLD_SLACK_MARGIN = 20
