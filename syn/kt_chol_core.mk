# The core is routed on M2 to M6 only. Its abstract blocks every layer that
# the core uses, and the engine around it (kt_chol_flat) reaches the core's
# M6 supply pins with M7 straps over it.
export MAX_ROUTING_LAYER = M6
