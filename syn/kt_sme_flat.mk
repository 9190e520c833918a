# The engine has about one million cells and 55 register files of 32 x 46,
# some 154,000 um^2, so the die is sized for about 44% utilization. The
# macros stand in the two edge columns of syn/macro_columns.tcl with their
# pins facing the core, which spares the macro placer a run on the flat
# netlist.
export DIE_AREA  = 0 0 600 600
export CORE_AREA = 5 5 595 595
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))macro_columns.tcl

# The clock tree of 195,000 registers spans 507 to 962 ps at the slow
# corner, and with every port on the nearest edge some 20,500 registers fed
# straight from inputs missed hold by up to 581 ps against the earliest
# arrival. The inputs are therefore placed near the clock port, and the
# placement density is lowered to leave the hold buffers room.
export PRE_IO_PLACEMENT_TCL = $(dir $(SDC_FILE))kt_sme_flat_pins.tcl
export PLACE_DENSITY = 0.55
