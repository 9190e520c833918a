# The sample read manager has 4,700 ports, mostly the two 1,024-bit data
# buses, which need a longer die edge than its cells do.
export DIE_AREA  = 0 0 130 130
export CORE_AREA = 5 5 125 125
