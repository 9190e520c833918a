MODEL_DIR     := dv/model
MODEL_SOURCES := $(MODEL_DIR)/kt_model.cpp $(MODEL_DIR)/kt_model_job.cpp $(MODEL_DIR)/kt_model_idft.cpp \
                 $(MODEL_DIR)/kt_model_precoder.cpp $(MODEL_DIR)/kt_model_dfts.cpp
MODEL_CXX     ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)

# for testbenches that call the model through DPI-C
KT_MODEL_DPI_SOURCES := $(MODEL_SOURCES) $(MODEL_DIR)/kt_model_dpi.cpp
KT_MODEL_DPI_FLAGS   := -I$(MODEL_DIR) -CFLAGS -I$(abspath $(MODEL_DIR))
VERILATOR_INCLUDE    = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include

UNIT_TESTS += model_selftest model_idft_saturation model_dpi float_model

.PHONY: test-model_selftest test-model_idft_saturation test-model_dpi test-float_model

test-model_selftest:
	mkdir -p $(BUILD_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(BUILD_DIR)/model_selftest $(MODEL_DIR)/kt_model_selftest.cpp $(MODEL_SOURCES)
	$(BUILD_DIR)/model_selftest

# The IDFT error bound on inputs whose output saturates far beyond 16 bits, in a binary of its own
# so that the two tests can run side by side.
test-model_idft_saturation:
	mkdir -p $(BUILD_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(BUILD_DIR)/model_idft_saturation $(MODEL_DIR)/kt_model_selftest.cpp $(MODEL_SOURCES)
	$(BUILD_DIR)/model_idft_saturation idft-saturation

# IDFT inputs that gather their energy into the partial sums of one stage
UNIT_TESTS += model_idft_gathered
.PHONY: test-model_idft_gathered
test-model_idft_gathered:
	mkdir -p $(BUILD_DIR)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(BUILD_DIR)/model_idft_gathered $(MODEL_DIR)/kt_model_selftest.cpp $(MODEL_SOURCES)
	$(BUILD_DIR)/model_idft_gathered idft-gathered

# The generated prototypes are compiled together with kt_model_dpi.cpp, so an import that
# disagrees with its C definition fails here instead of corrupting arguments. The testbench then
# runs in the simulator that SIM selects.
test-model_dpi:
	$(VERILATOR) --cc -Wno-fatal -Wno-lint -Wno-style --top-module kt_model_dpi_tb -Mdir $(BUILD_DIR)/model_dpi_header \
	    $(KT_MODEL_DPI_FLAGS) $(MODEL_DIR)/kt_model_dpi_tb.sv
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -fsyntax-only -I$(VERILATOR_INCLUDE) -I$(VERILATOR_INCLUDE)/vltstd \
	    -include $(BUILD_DIR)/model_dpi_header/Vkt_model_dpi_tb__Dpi.h $(MODEL_DIR)/kt_model_dpi.cpp
	$(call tb_run,$(BUILD_DIR)/model_dpi,kt_model_dpi_tb,-I$(MODEL_DIR) $(MODEL_DIR)/kt_model_dpi_tb.sv $(KT_MODEL_DPI_SOURCES),,$(KT_MODEL_DPI_FLAGS),)

# unit tests of the floating-point model, the channel models and the case writer
test-float_model:
	python3 -m unittest discover -s dv/py -p "test_*.py"

# The case specs of the modes run through the model alone and checked against the float model,
# so that the targets are held on the specification itself, apart from any design.
MODEL_CASES := adaptive_accuracy approximate_report stress_robustness corner_boundary_step review_bases \
               review_spread dfts_faded
MODEL_LIB   := $(BUILD_DIR)/model_cases/libkt_model.so

UNIT_TESTS += model_cases
.PHONY: test-model_cases

$(MODEL_LIB): $(MODEL_SOURCES) $(MODEL_DIR)/kt_model.h
	mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -shared -fPIC -o $@ $(MODEL_SOURCES)

test-model_cases: $(MODEL_LIB)
	@status=0; for name in $(MODEL_CASES); do \
	  dir=$(BUILD_DIR)/model_cases/$$name; \
	  python3 dv/py/kt_case.py dv/tests/cases/$$name.json $$dir > /dev/null || { status=1; continue; }; \
	  python3 dv/py/kt_model_run.py $$dir --model $(MODEL_LIB) --caps 0xD || { status=1; continue; }; \
	  python3 dv/py/kt_check.py $$dir --symbols $$dir/symbols.txt --memory $$dir/dump.hex \
	    || { echo "$$name: kt_check.py failed"; status=1; }; \
	done; exit $$status
