# JOB PATH TESTS
# Error cases of the job path, registers and resets, on the shared top-level testbench build.
JOBPATH_TOP_TESTS := top_rlast top_status_fail top_write_timeout top_write_b_timeout top_irq_race \
                     top_regs_fields top_reset_points top_abort_backpressure \
                     top_reset_edge

TOP_TESTS  += $(JOBPATH_TOP_TESTS) top_min_regs
UNIT_TESTS += regs_header

.PHONY: $(addprefix test-,$(JOBPATH_TOP_TESTS)) test-top_min_regs test-regs_header

$(addprefix test-,$(JOBPATH_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*

# MINIMAL BUILD
# The same testbench around the minimal build, for the register tests and one small job. Under
# SIM=verilator one build serves the three runs, and it skips C++ optimization, because the runs
# are short.
TOP_MIN_DIR := $(BUILD_DIR)/top_min
TOP_MIN_F   := $(TOP_MIN_DIR)/kt_tb_min.f
TOP_MIN_TB  := $(TOP_MIN_DIR)/sim

ifeq ($(SIM),verilator)
TOP_MIN_DEP := $(TOP_MIN_TB)
TOP_MIN_RUN  = $(TOP_MIN_TB) $(VERILATOR_RUN) +seed=$(SEED) +minimal_build
else
TOP_MIN_DEP :=
TOP_MIN_RUN  = $(call fourstate_run,$(TOP_MIN_DIR),kt_tb_top,-f $(TOP_MIN_F) $(TOP_DPI_SOURCES),+seed=$(SEED) \
                 +minimal_build,,kt_mud)
endif

$(TOP_MIN_TB): $(TOP_TB_DEPS) $(TOP_MIN_F)
	$(VERILATOR) $(VERILATOR_FLAGS) $(KT_MODEL_DPI_FLAGS) -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0' \
	    --top-module kt_tb_top -Mdir $(TOP_MIN_DIR) -o sim -f $(TOP_MIN_F) -f $(TOP_TB_DPI)

$(TOP_MIN_F): $(TB_F)
	mkdir -p $(TOP_MIN_DIR)
	sed 's#^-f $(RTL_F)$$#-f $(RTL_MIN_F)#' $(TB_F) > $@
	grep -q -- '^-f $(RTL_MIN_F)$$' $@

test-top_min_regs: $(TOP_MIN_F) $(TOP_MIN_DEP)
	$(TOP_MIN_RUN) +test=top_regs
	$(TOP_MIN_RUN) +test=top_regs_fields
	$(TOP_MIN_RUN) +test=top_smoke

# REGISTER HEADER
test-regs_header:
	python3 dv/py/kt_regs_header.py doc/interface.rst sw/include/kt_mud_regs.h
