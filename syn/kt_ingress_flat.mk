# Port budgets count from one register's clock pin in each corner. With the
# earliest arrival over both corners, which is the BC one, the sample and
# channel read data at WC met their first registers about 245 ps late, and
# the hold repair put 6.4% of the cells on those paths.
export PORT_BUDGET_PER_CORNER = 1
