# FAULT TESTS
# Error cases at the ports that only unit tests reached before, on the shared top-level
# testbench build.
FAULT_TOP_TESTS := top_stray_beat top_port_fatal top_errlog_pop top_dfts_reset_points top_abort_wide

TOP_TESTS += $(FAULT_TOP_TESTS)

.PHONY: $(addprefix test-,$(FAULT_TOP_TESTS))

$(addprefix test-,$(FAULT_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*
