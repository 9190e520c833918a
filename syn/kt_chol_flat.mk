# The five cores are hard macros from the abstract of the core's own layout
# (make pnr PNR_UNITS=kt_chol_core), one Liberty model for each corner. The
# abstract blocks every routing layer over a core, so the glue logic and its
# wires stay in the channels around the cores.
CORE_ABSTRACT := $(ABSTRACT_DIR)/kt_chol_core
ifeq ($(wildcard $(CORE_ABSTRACT)/kt_chol_core.lef),)
  $(error no abstract of kt_chol_core in $(CORE_ABSTRACT))
endif
export ADDITIONAL_LEFS += $(CORE_ABSTRACT)/kt_chol_core.lef
export WC_LIB_FILES    += $(CORE_ABSTRACT)/kt_chol_core_WC.lib
export BC_LIB_FILES    += $(CORE_ABSTRACT)/kt_chol_core_BC.lib
export GDS_ALLOW_EMPTY  = fake.*|kt_chol_core

# The cores stand in two rows, three above and two below, with a channel of
# 100 um between the rows and 60 um between the cores of a row. The context
# pins of every core face the middle channel, because the completion pick
# runs from the done flags of every core to the accept input of every core
# in one cycle. In one row of five the path from the last core to the first
# missed setup at WC by 320.6 ps. At 80 um between the cores the pick from
# the first upper core to the last still missed by 23.4 ps. At 40 um global
# routing overflowed in the channels, which carry the X rows of the upper
# cores and the A' rows to the top of the die (3,954 nets across 3,546
# tracks, while 559 response pins stood on the top edge above one channel).
# The A' rows also crowded the 51 um that were left above the upper row, so
# the rows keep about 90 um to the top and bottom of the die.
export DIE_AREA            = 0 0 1350 1020
export CORE_AREA           = 2 2 1348 1018
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))chol_cores.tcl

# The request and response pins stand on the left and right edges at the
# height of the middle channel. The pin placer runs again after global
# placement, so the same constraints are read there too.
export IO_CONSTRAINTS       = $(dir $(SDC_FILE))kt_chol_flat_pins.tcl
export PRE_IO_PLACEMENT_TCL = $(dir $(SDC_FILE))kt_chol_flat_pins.tcl

# Global routing may end with a few edges over capacity and leave them to
# detailed routing, whose rule count the layout target checks. Without the
# pin constraints it ended four horizontal and two vertical edges over
# capacity, where the response pins came down between the cores.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion

# The tree ignores the insertion delay of the cores and is built with a
# limit on its skew. The registers inside a core sit from 378 to 858 ps
# behind its clock pin at WC. A tree that matched the glue registers to that
# delay clocked them up to 890 ps later than the cores' clock pins, so that
# the earliest outputs of the cores missed hold at the glue registers, and
# the hold repair inserted 63,865 buffers. Without the delay but also without
# a limit the tree still reached the glue registers up to 500 ps after the
# cores' clock pins, and the repair inserted 16,808 buffers after the tree
# alone.
export CTS_ARGS = -no_insertion_delay -max_skew 40

# Port budgets count from one register's clock pin in each corner, because
# the neighbouring units see the same corner.
export PORT_BUDGET_PER_CORNER = 1

# The supply grid adds M7 straps, which reach the cores' M6 supply pins.
export PDN_TCL = $(dir $(SDC_FILE))pdn_cores.tcl
