# The pass holds 260 RAM macros of 128 x 64 in the IDFT and 23 register
# files of 32 x 46 in the scratch reader, each with its pins along one edge.
# The macro placer packs them about 2 um apart with most pin edges facing
# the next macro, where the gaps cannot take the pins' wires, so the macros
# are placed in columns whose pin edges face channels of standard cells.
export DIE_AREA  = 0 0 540 540
export CORE_AREA = 5 5 535 535
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))macro_columns.tcl

# The tree is built with a limit on its skew, because the hold repair of
# the layout without one inserted 29,792 buffers. CTS_ARGS replaces the
# flow's own arguments.
export CTS_ARGS = -max_skew 40

# Port budgets count from one register's clock pin in each corner. The
# earliest arrival over both corners comes from BC, so at WC every input
# would meet its register about 225 ps late and the hold repair would pad
# nearly every input path.
export PORT_BUDGET_PER_CORNER = 1
