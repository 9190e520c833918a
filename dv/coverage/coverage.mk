# COVERAGE
COV_DIR             := $(BUILD_DIR)/coverage
COV_TESTS           ?= $(filter-out top_smoke_verilator $(if $(COV_SKIP_SIM_FREE),$(COV_SIM_FREE)),$(TOP_TESTS) $(UNIT_TESTS))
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
#
# Of these, all but bfm_checker_faults run commands that do not depend on SIM, and make test runs
# the same commands, so CI sets COV_SKIP_SIM_FREE=1 to run them once, in make test.
COV_SIM_FREE := model_selftest model_idft_saturation model_idft_gathered model_cases float_model regs_header \
                top_smoke_fourstate top_xstart chol_fourstate model_precoder_conjugate
COV_NO_DATA  := $(COV_SIM_FREE) bfm_checker_faults

# Runs start in the order of COV_RUNS, so the longest ones are put first: the top-level tests in
# the order of TEST_FIRST, and the unit tests with the longest builds in the order below.
COV_UNIT_FIRST := sched_sme idft sme sme_step precoder pack pack_macros chol chol_small
cov_order       = $(filter $(2),$(1)) $(filter-out $(1),$(2))

# The top-level tests share one testbench build, the minimal-build tests (named top_min_*) and the
# BFM tests (bfm_*) one each. Each group waits for its own build only, so that the top-level tests
# start while the other two builds are made, and the tests of a group run side by side under make
# -j without building. Every unit test gets its own build folder, because some share one in the
# normal run (chol and chol_rate).
COV_TOP     := $(filter $(TOP_TESTS),$(COV_TESTS))
COV_TOP_MIN := $(filter top_min_%,$(COV_TOP))
COV_TOP_BFM := $(filter bfm_%,$(COV_TOP))
COV_TOP_TB  := $(call cov_order,$(TEST_FIRST),$(filter-out $(COV_TOP_MIN) $(COV_TOP_BFM),$(COV_TOP)))
COV_UNIT    := $(call cov_order,$(COV_UNIT_FIRST),$(filter-out $(TOP_TESTS),$(COV_TESTS)))
COV_RUNS    := $(addprefix cov-run-top-,$(COV_TOP_TB) $(COV_TOP_MIN) $(COV_TOP_BFM)) \
               $(addprefix cov-run-,$(COV_UNIT))
COV_TOP_ENV  = BUILD_DIR=$(COV_DIR)/top SIM=verilator 'VERILATOR_FLAGS=$(COV_VERILATOR_FLAGS) $(COV_BUILD_JOBS)'

# Verilator gives its compile no -j when it finds a make jobserver, so every build of this step
# compiles on the slots of the coverage make, and a build whose slots are all held by runs compiles
# one file at a time. The top-level testbench build is the longest job of the step, so it leaves
# the jobserver and compiles with COV_TOP_JOBS jobs of its own.
COV_TOP_JOBS ?= $(JOBS)
COV_LEAVE_JOBSERVER_top_tb := MAKEFLAGS=

COV_BUILD_top_tb       := $(COV_DIR)/top/top_tb/sim
COV_BUILD_top_min      := $(COV_DIR)/top/top_min/sim
COV_BUILD_bfm_selftest := $(COV_DIR)/top/bfm_selftest/bfm_selftest

# SHARED UNIT BUILDS
# A unit test named on the left runs on the build folder of the test on its right, as in the normal
# run, and waits for it, so that the model is built once and Verilator skips the second build.
COV_SHARED := chol_rate:chol
cov_folder  = unit/$(or $(patsubst $(1):%,%,$(filter $(1):%,$(COV_SHARED))),$(1))

# C++ OPTIMIZATION
# The optimized coverage builds compile at -O1, because GCC spends about ten times as long at -Os
# or -O2 on the design's large evaluation functions (157 s against 13 s of CPU for one file of
# 1.7 MB in the top-level testbench build). Most unit testbenches run for seconds, so their C++
# compiles without optimization. The units named here run long enough in Verilator to be
# optimized (pack takes 164 s of CPU at -O0 and 83 s at -O1, build and run).
COV_OPT            := -O1
COV_UNIT_OPTIMIZED := sched_sme idft sme sme_step precoder pack pack_macros
cov_unit_flags      = -MAKEFLAGS OPT_FAST=$(if $(filter $(1),$(COV_UNIT_OPTIMIZED)),$(COV_OPT),-O0)

# RUN ONE TEST
# The run option gets a fresh file name from mktemp for every simulator run, because one test
# rule can run the simulator several times. The $ is doubled once more so that the test rule
# hands the command substitution on to its own shell. The CPU time of the test comes from the
# shell's times, whose second line counts its children.
# $(call cov_run,test,build folder,more Verilator options)
define cov_run
rm -rf $(COV_DIR)/data/$(1); mkdir -p $(COV_DIR)/data/$(1) $(COV_DIR)/$(2); start=$$(date +%s); \
$(MAKE) -s BUILD_DIR=$(COV_DIR)/$(2) SIM=verilator 'VERILATOR_FLAGS=$(COV_VERILATOR_FLAGS) $(3)' \
    'VERILATOR_RUN=$(VERILATOR_RUN) +verilator+coverage+file+$$$$(mktemp $(abspath $(COV_DIR))/data/$(1)/run.XXXXXX)' \
    test-$(1) > $(COV_DIR)/data/$(1)/test.log 2>&1; \
status=$$?; echo $$status > $(COV_DIR)/data/$(1)/status; times > $(COV_DIR)/data/$(1)/times; \
if [ $$status = 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
cpu=$$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($$i, part, "m"); total += part[1] * 60 + part[2] } } \
    END { printf "%d", total }' $(COV_DIR)/data/$(1)/times); \
printf '%-6s %-28s %6d s %6d s CPU  %s\n' $$verdict $(1) $$(($$(date +%s) - start)) $$cpu $(COV_DIR)/data/$(1)/test.log
endef

.PHONY: coverage cov-build-top_tb cov-build-top_min cov-build-bfm_selftest $(COV_RUNS)

coverage: $(COV_RUNS)
	python3 dv/coverage/report.py --dir $(COV_DIR) --min $(COV_MIN) --tool $(VERILATOR_COVERAGE) \
	    --no-data '$(COV_NO_DATA)' $(COV_TESTS)

# Each build holds a lock, because the smoke test of make test can ask for the top-level build
# (TOP_SMOKE_SHARED in dv/tests/tests.mk) while this step makes it. COV_BUILD_LOG names the log
# of that second caller, which must not truncate the log of the build under way.
COV_BUILD_LOG ?= build_$*

cov-build-top_tb cov-build-top_min cov-build-bfm_selftest: cov-build-%:
	mkdir -p $(COV_DIR)/top
	$(COV_LEAVE_JOBSERVER_$*) flock $(COV_DIR)/top/build_$*.lock $(MAKE) -s $(COV_TOP_ENV) $(COV_BUILD_$*) \
	    > $(COV_DIR)/top/$(COV_BUILD_LOG).log 2>&1 || { tail -n 20 $(COV_DIR)/top/$(COV_BUILD_LOG).log; exit 1; }

cov-build-top_tb: COV_BUILD_JOBS := -j $(COV_TOP_JOBS) -MAKEFLAGS OPT_FAST=$(COV_OPT)

$(addprefix cov-run-top-,$(COV_TOP_TB)): cov-run-top-%: cov-build-top_tb
	@$(call cov_run,$*,top)

$(addprefix cov-run-top-,$(COV_TOP_MIN)): cov-run-top-%: cov-build-top_min
	@$(call cov_run,$*,top)

$(addprefix cov-run-top-,$(COV_TOP_BFM)): cov-run-top-%: cov-build-bfm_selftest
	@$(call cov_run,$*,top)

$(addprefix cov-run-,$(COV_UNIT)): cov-run-%:
	@$(call cov_run,$*,$(call cov_folder,$*),$(call cov_unit_flags,$*))

cov_wait = $(if $(filter-out $(COV_UNIT),$(1) $(2)),,$(eval cov-run-$(1): cov-run-$(2)))
$(foreach pair,$(COV_SHARED),$(call cov_wait,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair)))))
