# PRECODER EXPORT TESTS
# Top-level tests of the precoder blocks on the shared testbench build. The conjugate case goes
# through the case writer and the float check like the corner cases.
PREC_TOP_TESTS := top_precoder top_precoder_write_error top_precoder_backpressure top_precoder_abort

TOP_TESTS += $(PREC_TOP_TESTS) top_precoder_conjugate

.PHONY: $(addprefix test-,$(PREC_TOP_TESTS)) test-top_precoder_conjugate perf-precoder

$(addprefix test-,$(PREC_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*

test-top_precoder_conjugate: $(TOP_TB_DEP)
	$(call run_cases,precoder_conjugate)

# Export jobs on the minimal build
TOP_TESTS += top_min_precoder
.PHONY: test-top_min_precoder
test-top_min_precoder: $(TOP_MIN_F) $(TOP_MIN_DEP)
	$(TOP_MIN_RUN) +test=top_precoder_unsupported

# The adaptive slot of target 1 with the export on, alone. make perf runs it after the other slots.
perf-precoder: $(TOP_TB)
	$(TOP_TB) $(VERILATOR_RUN) +seed=$(SEED) +test=perf_precoder

# The conjugate case through the bit-true model alone, with the export built, so that the
# downlink check holds on the specification apart from any design.
UNIT_TESTS += model_precoder_conjugate
.PHONY: test-model_precoder_conjugate
test-model_precoder_conjugate: $(MODEL_LIB)
	dir=$(BUILD_DIR)/model_cases/precoder_conjugate; \
	python3 dv/py/kt_case.py dv/tests/cases/precoder_conjugate.json $$dir > /dev/null && \
	python3 dv/py/kt_model_run.py $$dir --model $(MODEL_LIB) --caps 0xE && \
	python3 dv/py/kt_check.py $$dir --memory $$dir/dump.hex
