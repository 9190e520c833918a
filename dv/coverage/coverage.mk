# COVERAGE
COV_DIR             := $(BUILD_DIR)/coverage
COV_TESTS           ?= $(filter-out top_smoke_verilator,$(TOP_TESTS)) $(UNIT_TESTS)
COV_MIN             ?= 90
VERILATOR_COVERAGE  ?= verilator_coverage
COV_VERILATOR_FLAGS := $(VERILATOR_FLAGS) --coverage-line --coverage-user

# top_smoke_verilator is left out, because it is top_smoke in Verilator on a testbench build of
# its own, and top_smoke runs the same seed on the shared build here.
#
# Tests that never end a simulation with $finish, so they can write no coverage data: the model's
# self-tests, case runs, conjugate check and header check are plain C++ or Python, every run of
# bfm_checker_faults is meant to stop on an assertion, and top_smoke_fourstate, top_xstart and
# chol_fourstate run in the four-state simulator.
COV_NO_DATA := model_selftest model_idft_saturation model_idft_gathered model_cases float_model regs_header \
               bfm_checker_faults top_smoke_fourstate top_xstart chol_fourstate model_precoder_conjugate

# The top-level tests share one testbench build, the minimal-build tests (named top_min_*) and the
# BFM tests (bfm_*) one each. Each group waits for its own build only, so that the top-level tests
# start while the other two builds are made, and the tests of a group run side by side under make
# -j without building. Every unit test gets its own build folder, because some share one in the
# normal run (chol and chol_rate).
COV_TOP     := $(filter $(TOP_TESTS),$(COV_TESTS))
COV_TOP_MIN := $(filter top_min_%,$(COV_TOP))
COV_TOP_BFM := $(filter bfm_%,$(COV_TOP))
COV_TOP_TB  := $(filter-out $(COV_TOP_MIN) $(COV_TOP_BFM),$(COV_TOP))
COV_UNIT    := $(filter-out $(TOP_TESTS),$(COV_TESTS))
COV_RUNS    := $(addprefix cov-run-top-,$(COV_TOP_TB) $(COV_TOP_MIN) $(COV_TOP_BFM)) \
               $(addprefix cov-run-,$(COV_UNIT))
COV_TOP_ENV := BUILD_DIR=$(COV_DIR)/top SIM=verilator 'VERILATOR_FLAGS=$(COV_VERILATOR_FLAGS)'

COV_BUILD_top_tb       := $(COV_DIR)/top/top_tb/sim
COV_BUILD_top_min      := $(COV_DIR)/top/top_min/sim
COV_BUILD_bfm_selftest := $(COV_DIR)/top/bfm_selftest/bfm_selftest

# RUN ONE TEST
# The run option gets a fresh file name from mktemp for every simulator run, because one test
# rule can run the simulator several times. The $ is doubled once more so that the test rule
# hands the command substitution on to its own shell.
define cov_run
rm -rf $(COV_DIR)/data/$(1); mkdir -p $(COV_DIR)/data/$(1) $(COV_DIR)/$(2); start=$$(date +%s); \
$(MAKE) -s BUILD_DIR=$(COV_DIR)/$(2) SIM=verilator 'VERILATOR_FLAGS=$(COV_VERILATOR_FLAGS)' \
    'VERILATOR_RUN=$(VERILATOR_RUN) +verilator+coverage+file+$$$$(mktemp $(abspath $(COV_DIR))/data/$(1)/run.XXXXXX)' \
    test-$(1) > $(COV_DIR)/data/$(1)/test.log 2>&1; \
status=$$?; echo $$status > $(COV_DIR)/data/$(1)/status; \
if [ $$status = 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
printf '%-6s %-28s %6d s  %s\n' $$verdict $(1) $$(($$(date +%s) - start)) $(COV_DIR)/data/$(1)/test.log
endef

.PHONY: coverage cov-build-top_tb cov-build-top_min cov-build-bfm_selftest $(COV_RUNS)

coverage: $(COV_RUNS)
	python3 dv/coverage/report.py --dir $(COV_DIR) --min $(COV_MIN) --tool $(VERILATOR_COVERAGE) \
	    --no-data '$(COV_NO_DATA)' $(COV_TESTS)

cov-build-top_tb cov-build-top_min cov-build-bfm_selftest: cov-build-%:
	mkdir -p $(COV_DIR)/top
	$(MAKE) -s $(COV_TOP_ENV) $(COV_BUILD_$*) > $(COV_DIR)/top/build_$*.log 2>&1 || \
	    { tail -n 20 $(COV_DIR)/top/build_$*.log; exit 1; }

$(addprefix cov-run-top-,$(COV_TOP_TB)): cov-run-top-%: cov-build-top_tb
	@$(call cov_run,$*,top)

$(addprefix cov-run-top-,$(COV_TOP_MIN)): cov-run-top-%: cov-build-top_min
	@$(call cov_run,$*,top)

$(addprefix cov-run-top-,$(COV_TOP_BFM)): cov-run-top-%: cov-build-bfm_selftest
	@$(call cov_run,$*,top)

$(addprefix cov-run-,$(COV_UNIT)): cov-run-%:
	@$(call cov_run,$*,unit/$*)
