# The clock tree reaches the clock pins of the line buffer macros about 240 ps
# ahead of the registers that take their read data, and the macro's read path
# is only one cell from those registers. The hold repair therefore keeps a
# margin, so that the slow corner holds after routing as well.
export HOLD_SLACK_MARGIN = 20
