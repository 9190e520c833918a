# The engine has about one million cells and 55 register files of 32 x 46,
# some 154,000 um^2, so the die is sized for about 44% utilization. The
# macros stand in the two edge columns of syn/macro_columns.tcl with their
# pins facing the core, which spares the macro placer a run on the flat
# netlist.
export DIE_AREA  = 0 0 600 600
export CORE_AREA = 5 5 595 595
export MACRO_PLACEMENT_TCL = $(dir $(SDC_FILE))macro_columns.tcl

# The tree is built with a limit on its skew, because about 20,000 registers
# take input ports straight and their hold has only the 50 ps input budget
# and the port wire to spend. Without the limit the tree reached its 195,000
# sinks between 507 and 963 ps at WC. CTS_ARGS replaces the flow's own
# arguments, which this router applies in any case.
export CTS_ARGS = -max_skew 40

# Port budgets count from one register's clock pin in each corner. The tree
# is some 230 ps slower at WC than at BC, and one earliest arrival over both
# corners would make every input miss hold at WC by that much.
export PORT_BUDGET_PER_CORNER = 1

# The routed wires take back part of what the hold repair after global
# routing leaves. A margin of 25 ps ended the repair at +25.0 ps, and the
# routed unit then missed hold at BC by 8.7 ps, on register to register
# paths of the step pipeline (meta) and the step storage's read registers.
# The repair therefore keeps 45 ps.
export HOLD_SLACK_MARGIN = 45
