# TOP-LEVEL TESTS
# Every test runs the testbench kt_tb_top and picks its test and seed by plusarg. The four-state
# simulator compiles it again for each run, which takes seconds. Under SIM=verilator one build
# serves every test.
TOP_TB_DIR  := $(BUILD_DIR)/top_tb
TOP_TB      := $(TOP_TB_DIR)/sim
TOP_TB_DPI  := dv/tb/kt_tb_dpi.f
TOP_TB_DEPS := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f \
                 dv/model/*.cpp dv/model/*.h dv/model/*.svh)
TOP_SOURCES := -f $(TB_F) -f $(TOP_TB_DPI)
# The four-state runs name the DPI sources one by one, so that fourstate_run can compile them once.
TOP_DPI_SOURCES       := $(strip $(file < $(TOP_TB_DPI)))
TOP_FOURSTATE_SOURCES := -f $(TB_F) $(TOP_DPI_SOURCES)
CASE_DIR    := $(BUILD_DIR)/top_cases
# extra plusargs of a top-level run, for example +stall_pct=10 of top_promotion_rate
TOP_PLUSARGS ?=

ifeq ($(SIM),verilator)
TOP_TB_DEP := $(TOP_TB)
TOP_RUN     = $(TOP_TB) $(VERILATOR_RUN) +seed=$(SEED) $(TOP_PLUSARGS)
else
TOP_TB_DEP :=
TOP_RUN     = $(call fourstate_run,$(BUILD_DIR)/top/$@,kt_tb_top,$(TOP_FOURSTATE_SOURCES),+seed=$(SEED) $(TOP_PLUSARGS),,kt_mud)
endif

CORNER_CASES := corner_identical_users corner_zero_column corner_near_far corner_near_far_clip corner_clipping

TOP_TESTS += top_smoke top_random top_errors top_reset top_regs top_corners top_accuracy top_llr_order
TOP_TESTS += top_modes top_promotion_rate top_accuracy_modes top_robustness top_boundary_step top_review_modes
TOP_TESTS += top_bound

# The generated files are compiled one by one rather than in groups, so that kt_tb_opt.mk can
# compile the files of the test processes without optimization.
$(TOP_TB): $(TOP_TB_DEPS) dv/tb/kt_tb_opt.mk
	mkdir -p $(TOP_TB_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) $(KT_MODEL_DPI_FLAGS) --output-groups 0 \
	    -MAKEFLAGS '-f $(abspath dv/tb/kt_tb_opt.mk)' --top-module kt_tb_top -Mdir $(TOP_TB_DIR) -o sim \
	    $(TOP_SOURCES)

.PHONY: top-tb test-top_smoke test-top_random test-top_errors test-top_reset test-top_regs \
        test-top_corners test-top_accuracy test-top_llr_order perf test-top_modes \
        test-top_promotion_rate test-top_accuracy_modes test-top_robustness test-top_boundary_step \
        test-top_review_modes test-top_bound
top-tb: $(TOP_TB)

test-top_smoke test-top_random test-top_errors test-top_reset test-top_regs test-top_modes \
test-top_promotion_rate: test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*

# Each case spec is written out by kt_case.py, run through the design and checked by kt_check.py.
# The design's outputs are also compared byte for byte against the model inside the run.
define run_cases
	@status=0; for name in $(1); do \
	  dir=$(CASE_DIR)/$$name; \
	  python3 dv/py/kt_case.py dv/tests/cases/$$name.json $$dir || { status=1; continue; }; \
	  $(TOP_RUN) +test=top_case +case=$$dir +symbols=$$dir/symbols.txt +memdump=$$dir/dump.hex \
	    || { echo "$$name: simulation failed"; status=1; continue; }; \
	  python3 dv/py/kt_check.py $$dir --symbols $$dir/symbols.txt --memory $$dir/dump.hex \
	    || { echo "$$name: kt_check.py failed"; status=1; }; \
	done; exit $$status
endef

test-top_corners: $(TOP_TB_DEP)
	$(call run_cases,$(CORNER_CASES))

test-top_accuracy: $(TOP_TB_DEP)
	$(call run_cases,accuracy_exact)

# Target 2, adaptive half, and the approximate-mode error per term count and initializer
test-top_accuracy_modes: $(TOP_TB_DEP)
	$(call run_cases,adaptive_accuracy approximate_report)

# Target 3 on the stress set
test-top_robustness: $(TOP_TB_DEP)
	$(call run_cases,stress_robustness)

# Error bound of every stepped subcarrier at 40 dB between layers, and the near-far jobs of target 3
test-top_bound: $(TOP_TB_DEP)
	$(call run_cases,stress_bound)

test-top_boundary_step: $(TOP_TB_DEP)
	$(call run_cases,corner_boundary_step)

test-top_review_modes: $(TOP_TB_DEP)
	$(call run_cases,review_bases review_spread)

test-top_llr_order: $(TOP_TB_DEP)
	python3 dv/py/kt_llr_order.py --seed $(SEED)
	$(call run_cases,llr_order)

# Not in TOP_TESTS because it is long: full-carrier jobs with the memory slowed down, the adaptive
# slot of target 1 back to back, two fully promoted slots against exact mode, and the exact and
# 16-layer design figures.
perf: $(TOP_TB)
	$(TOP_TB) $(VERILATOR_RUN) +seed=$(SEED) +test=perf

# The full-promotion comparison of make perf alone, on channels drawn for it
.PHONY: perf-promotion
perf-promotion: $(TOP_TB)
	$(TOP_TB) $(VERILATOR_RUN) +seed=$(SEED) +test=perf +perf_promotion

# The smoke test from unknown initial values, and the smoke test in Verilator. The Verilator build
# of the smoke test skips C++ optimization, which halves its build time, because it runs for a few
# thousand cycles only.
TOP_TESTS += top_smoke_fourstate top_smoke_verilator
.PHONY: test-top_smoke_fourstate test-top_smoke_verilator
test-top_smoke_fourstate:
	$(call fourstate_run,$(BUILD_DIR)/top/$@,kt_tb_top,$(TOP_FOURSTATE_SOURCES),+seed=$(SEED) +test=top_smoke)

ifneq ($(TOP_SMOKE_SHARED),1)
test-top_smoke_verilator:
	$(call verilator_run,$(BUILD_DIR)/top_tb_smoke,kt_tb_top,$(TOP_SOURCES),+seed=$(SEED) +test=top_smoke, \
	    $(KT_MODEL_DPI_FLAGS) -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0')
else
# SHARED SMOKE BUILD
# With TOP_SMOKE_SHARED=1, as in CI, the smoke test runs on the coverage build of the same
# testbench, which the coverage step makes anyway, and it waits for that build under its lock or
# makes it when the coverage step has not. The recipe calls $(MAKE_COMMAND) and not $(MAKE), so
# that the dry run of dv/run_tests.py prints the build and does not start it. The test is no
# longer among the first to start, because most of its time is now spent waiting for the build.
TEST_FIRST := $(filter-out top_smoke_verilator,$(TEST_FIRST))

test-top_smoke_verilator:
	mkdir -p $(BUILD_DIR)/top_tb_smoke
	$(MAKE_COMMAND) -s cov-build-top_tb COV_BUILD_LOG=build_top_tb_smoke
	echo "[sim] simulation ran" && $(COV_BUILD_top_tb) $(VERILATOR_RUN) +seed=$(SEED) +test=top_smoke \
	    +verilator+coverage+file+$(BUILD_DIR)/top_tb_smoke/coverage.dat
endif

# Reset from unknown state on the RTL, with the port checks of make netlist-xstart. It runs in the
# four-state simulator whatever SIM says, because a two-state run has no unknown state to start from.
TOP_TESTS += top_xstart
.PHONY: test-top_xstart
test-top_xstart:
	$(call fourstate_run,$(BUILD_DIR)/top/$@,kt_tb_xstart,-f $(RTL_F) +incdir+dv/tb dv/tb/kt_tb_xstart.sv)
