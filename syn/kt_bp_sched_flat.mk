# The window banks and the inverse store take 196 register-file macros of
# 64 x 64 and the step rows 14 of 32 x 46, about half of a core at the
# default utilization, so the core is made larger to leave the macro pins
# channels.
export CORE_UTILIZATION = 30

# The tree is built with a limit on its skew, because the hold repair of
# the layout without one inserted 45,043 buffers, about a quarter of the
# unit's cells. CTS_ARGS replaces the flow's own arguments.
export CTS_ARGS = -max_skew 40

# Port budgets count from one register's clock pin in each corner. The
# earliest arrival over both corners comes from BC, so at WC every input
# would meet its register about 225 ps late and the hold repair would pad
# nearly every input path.
export PORT_BUDGET_PER_CORNER = 1
