# The unit has about 7,450 ports, mostly the read data buses, which pass
# through the arbiters to two sinks each. They need a longer die edge than
# its cells do.
export DIE_AREA  = 0 0 220 220
export CORE_AREA = 5 5 215 215
