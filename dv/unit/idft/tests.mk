IDFT_UNIT_DIR := dv/unit/idft
IDFT_SOURCES  := rtl/pkg/kt_pkg.sv rtl/pkg/kt_idft_if.sv -f rtl/common/kt_common.f \
                 -f rtl/common/kt_common_chk.f -f rtl/idft/kt_idft.f -f rtl/idft/kt_idft_chk.f
IDFT_TB       := $(IDFT_SOURCES) $(IDFT_UNIT_DIR)/tb_idft.sv
IDFT_COMPARE  := $(BUILD_DIR)/idft_compare

UNIT_TESTS += idft

.PHONY: test-idft

# Inputs and bit-true expected outputs are drawn at test time by the Python model, which the C++
# model must match before the design runs. The outputs are then held against numpy.fft and against
# the C++ model. The second build maps the frame buffers to the RAM macro models. The last run uses
# inputs from the C++ model that concentrate each transform in one output, saturate it or gather
# their energy into the partial sums of one stage.
test-idft:
	python3 $(IDFT_UNIT_DIR)/idft_cases.py generate $(BUILD_DIR)/idft_cases --seed $(SEED)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $(IDFT_COMPARE) $(IDFT_UNIT_DIR)/idft_compare.cpp $(MODEL_SOURCES)
	$(IDFT_COMPARE) expected $(BUILD_DIR)/idft_cases
	$(call tb_run,$(BUILD_DIR)/idft,tb_idft,$(IDFT_TB),+cases=$(BUILD_DIR)/idft_cases,,kt_idft)
	python3 $(IDFT_UNIT_DIR)/idft_cases.py check $(BUILD_DIR)/idft_cases
	$(IDFT_COMPARE) design $(BUILD_DIR)/idft_cases
	$(call tb_run,$(BUILD_DIR)/idft_macros,tb_idft,+define+KT_RAM_MACROS -f dv/macros/macros.f $(IDFT_TB),+cases=$(BUILD_DIR)/idft_cases,,kt_idft)
	python3 $(IDFT_UNIT_DIR)/idft_cases.py check $(BUILD_DIR)/idft_cases
	$(IDFT_COMPARE) design $(BUILD_DIR)/idft_cases
	mkdir -p $(BUILD_DIR)/idft_model_cases
	$(IDFT_COMPARE) generate $(BUILD_DIR)/idft_model_cases $(SEED)
	$(call tb_run,$(BUILD_DIR)/idft_model,tb_idft,$(IDFT_TB),+cases=$(BUILD_DIR)/idft_model_cases,,kt_idft)
	$(IDFT_COMPARE) design $(BUILD_DIR)/idft_model_cases
