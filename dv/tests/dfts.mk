# DFT-S-OFDM TESTS
# Jobs with DFT-s-OFDM layers on the shared top-level testbench build, and the minimal build's
# refusal of the parts it does not contain.
DFTS_TOP_TESTS := top_dfts top_dfts_errors top_dfts_deadlock top_dfts_fence top_dfts_backup top_dfts_reset \
                  top_dfts_backpressure

TOP_TESTS += $(DFTS_TOP_TESTS) top_dfts_faded top_min_unsupported

.PHONY: $(addprefix test-,$(DFTS_TOP_TESTS)) test-top_dfts_faded test-top_min_unsupported

$(addprefix test-,$(DFTS_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*

# Half the allocation faded, checked against the floating-point model after the run.
test-top_dfts_faded: $(TOP_TB_DEP)
	$(call run_cases,dfts_faded)

test-top_min_unsupported: $(TOP_MIN_F) $(TOP_MIN_DEP)
	$(TOP_MIN_RUN) +test=top_min_unsupported
