# The clock tree reaches the read clock of the line buffer macros about
# 240 ps ahead of the FIFO registers that take their read data through one
# cell. Without a margin the routed layout misses hold at the slow corner by
# 4.6 ps (TNS -6.6 ps) on these paths, so the hold repair keeps 20 ps.
export HOLD_SLACK_MARGIN = 20
