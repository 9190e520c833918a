# The core is routed on M2 to M6 only. Its abstract blocks every layer that
# the core uses, and the engine around it (kt_chol_flat) reaches the core's
# M6 supply pins with M7 straps over it.
export MAX_ROUTING_LAYER = M6

# The pins keep fixed edges, which the floorplan of kt_chol_flat is drawn
# for. The pin placer runs again after global placement, so the same
# constraints are read there too.
export IO_CONSTRAINTS       = $(dir $(SDC_FILE))kt_chol_core_pins.tcl
export PRE_IO_PLACEMENT_TCL = $(dir $(SDC_FILE))kt_chol_core_pins.tcl
