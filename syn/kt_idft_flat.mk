# The IDFT holds 260 RAM macros of 128 x 64, each with its pins along one
# edge. Packed by the macro placer, most pin edges face the next macro
# across a gap of about 2 um that cannot take their wires, so the macros are
# placed in columns whose pin edges face channels of standard cells, on the
# die of the transform pass, which routes so with the same macros.
export DIE_AREA  = 0 0 540 540
export CORE_AREA = 5 5 535 535
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))macro_columns.tcl
