# The engine has about one million cells and 55 register files of 32 x 46,
# some 154,000 um^2, so the die is sized for about 44% utilization. The
# macros stand in the two edge columns of syn/macro_columns.tcl with their
# pins facing the core, which spares the macro placer a run on the flat
# netlist.
export DIE_AREA  = 0 0 600 600
export CORE_AREA = 5 5 595 595
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))macro_columns.tcl
