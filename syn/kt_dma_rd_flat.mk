# The sample read manager has 4,700 ports, mostly the two 1,024-bit data
# buses, which need a longer die edge than its cells do.
export DIE_AREA  = 0 0 130 130
export CORE_AREA = 5 5 125 125

# Port budgets count from one register's clock pin in each corner. With the
# earliest arrival over both corners, which is the BC one, the read data at
# WC met its first register about 90 ps late, and the hold repair put 6.6%
# of the cells on those paths.
export PORT_BUDGET_PER_CORNER = 1
