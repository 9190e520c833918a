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

# The cores stand in one row of 367 um squares with their A' pins facing the
# bottom channel, their X pins the top channel and their context pins the
# channels between them. The top channel is the wider one, because the X rows
# of all five cores meet there at the response multiplexer.
export DIE_AREA            = 0 0 2016 560
export CORE_AREA           = 2 2 2014 558
export MACRO_ROW_Y         = 84
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))macro_row.tcl

# Port budgets count from one register's clock pin in each corner, because
# the tree is balanced against the insertion delay of the cores, which is
# much longer at WC than at BC.
export PORT_BUDGET_PER_CORNER = 1

# The supply grid adds M7 straps, which reach the cores' M6 supply pins.
export PDN_TCL = $(dir $(SDC_FILE))pdn_cores.tcl
