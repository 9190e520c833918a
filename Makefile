BUILD_DIR ?= build
JOBS      ?= 2
SEED      ?= 1

RTL_F     := rtl/kt_mud.f
RTL_MIN_F := rtl/kt_mud_min.f
CHK_F     := rtl/kt_mud_chk.f
TB_F      := dv/tb/kt_tb.f

VERILATOR       ?= verilator
VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style
VERILATOR_RUN   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# test rules put their simulator output folders inside it
$(shell mkdir -p $(BUILD_DIR))

# SIMULATION
# Every testbench is compiled and run by tb_run. SIM picks the simulator: fourstate, the default,
# comes from tools/tools.mk, and verilator serves coverage and the Verilator smoke test.
# $(call tb_run,build folder,top,sources and options,plusargs,Verilator-only options,module started
# from a random state in the four-state simulator)
SIM ?= fourstate
tb_run = $(call $(SIM)_run,$(1),$(2),$(3),$(4),$(5),$(6))
verilator_run = $(VERILATOR) $(VERILATOR_FLAGS) $(5) --top-module $(2) -Mdir $(1) -o sim $(3) && \
                echo "[sim] simulation ran" && $(1)/sim $(VERILATOR_RUN) $(4)

UNIT_TESTS :=
TOP_TESTS  :=

# The longest tests start first, so that the run does not end on one of them alone. The list only
# orders the run, and every test of UNIT_TESTS and TOP_TESTS runs whether it is named here or not.
TEST_FIRST := top_smoke_verilator top_corners top_accuracy_modes sched_sme top_dfts top_dfts_deadlock top_dfts_backpressure \
              top_precoder_abort bfm_selftest model_cases top_precoder top_dfts_fence top_accuracy top_modes \
              top_review_modes top_boundary_step top_port_fatal top_bound top_precoder_backpressure top_robustness \
              top_errors top_dfts_errors top_min_regs top_random

.PHONY: all test lint lint-default lint-min lint-idft lint-precoder check-tools clean
all: lint test

include $(wildcard dv/unit/*/tests.mk)
include $(wildcard dv/model/tests.mk)
include $(wildcard dv/tb/tests.mk)
include $(wildcard dv/tests/tests.mk)
include $(wildcard dv/tests/jobpath.mk)
include $(wildcard dv/tests/dfts.mk)
include $(wildcard dv/tests/prec.mk)
include $(wildcard dv/tests/faults.mk)
include $(wildcard dv/tests/queue.mk)
include dv/formal/formal.mk
include dv/coverage/coverage.mk

# TEST_JOBS sets how many tests run at once, by default half the cores.
test:
	python3 dv/run_tests.py --build $(BUILD_DIR) $(if $(TEST_JOBS),--jobs $(TEST_JOBS)) --first '$(TEST_FIRST)' \
	    $(UNIT_TESTS) $(TOP_TESTS)

# LINT
# Verilator waivers are in rtl/lint.vlt, each with its reason. Two slang warnings are off:
# useless-cast, because width casts are written out at each arithmetic step to show the widths,
# and case-redundant-default, because every case keeps a default arm so that no latch can form.
SLANG_FLAGS := -Werror -Wextra -Wno-useless-cast -Wno-case-redundant-default --quiet

lint: lint-default lint-min lint-idft lint-precoder

lint-default:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) -f $(CHK_F) --top-module kt_mud
	slang --top kt_mud -f $(RTL_F) -f $(CHK_F) $(SLANG_FLAGS)

lint-min:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_MIN_F) -f $(CHK_F) --top-module kt_mud
	slang --top kt_mud -f $(RTL_MIN_F) -f $(CHK_F) $(SLANG_FLAGS)

# The IDFT is also linted on its own behind a flat-port wrapper, as its unit test builds it.
lint-idft:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt $(IDFT_UNIT_DIR)/lint.vlt $(IDFT_SOURCES) \
	    $(IDFT_UNIT_DIR)/idft_lint_top.sv --top-module idft_lint_top
	slang --top idft_lint_top $(IDFT_SOURCES) $(IDFT_UNIT_DIR)/idft_lint_top.sv $(SLANG_FLAGS)

# The precoder export is also linted on its own, as in its unit test.
lint-precoder:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt $(PRECODER_UNIT_DIR)/lint.vlt $(PRECODER_SOURCES) \
	    $(PRECODER_UNIT_DIR)/precoder_lint_top.sv --top-module precoder_lint_top
	slang --top precoder_lint_top $(PRECODER_SOURCES) $(PRECODER_UNIT_DIR)/precoder_lint_top.sv $(SLANG_FLAGS)

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each on a copy of the tree. The runs and the
# proofs do not depend on each other, so make -j runs them side by side.
.PHONY: mutants mutants-run mutants-equiv
mutants: mutants-run mutants-equiv

# Every copy of the tree takes the DPI model from one folder, where it is compiled once.
mutants-run:
	FOURSTATE_DPI_DIR=$(abspath $(BUILD_DIR))/mutants/fourstate_dpi python3 dv/mutants/run.py --work $(BUILD_DIR)/mutants --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT)

# Survivors shown equivalent to the design, from dv/mutants/equiv.tsv.
mutants-equiv:
	python3 dv/mutants/equiv.py --work $(BUILD_DIR)/mutants/equiv --jobs $(MUTANT_JOBS) --timeout $(EQUIV_TIMEOUT)

# Wall-clock limits in seconds for one mutant's test and for one equivalence proof. A run that hits
# its limit has no verdict and fails the target.
MUTANT_JOBS    ?= 4
MUTANT_TIMEOUT ?= 900
EQUIV_TIMEOUT  ?= 1200

check-tools: tools-check
	@for tool in $(VERILATOR) slang python3 g++ flock; do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

clean:
	rm -rf $(BUILD_DIR)

TOP    := kt_mud
PARAMS :=

# LAYOUT UNITS
# Each unit is laid out alone, from syn/<unit>.f where there is one. The Gram
# array is laid out at 64 lanes, and the Cholesky core with the three contexts
# of the full design. The IDFT is laid out inside the transform pass, and
# syn/kt_idft_flat.f stays for the equivalence runs of its parts.
PNR_UNITS ?= kt_demap_flat kt_bp_sched_flat kt_gram_flat kt_sme_flat kt_chol_core kt_chol_flat \
             kt_pack_flat kt_dma_rd_flat kt_dma_wr_flat kt_ctl_flat kt_precoder_flat kt_ingress_flat \
             kt_dfts_pass_flat kt_fetch_flat
PNR_PARAMS_kt_gram_flat := Lanes=64
PNR_PARAMS_kt_chol_core := Contexts=3

# The whole Cholesky engine holds its five cores as hard macros, from the
# abstract of the core's own layout.
PNR_ABSTRACTS          := kt_chol_core
PNR_MACROS_kt_chol_flat := kt_chol_core

include tools/tools.mk
