# QUEUED JOB TESTS
# Jobs queued behind one another and their status records, on the shared top-level testbench build.
QUEUE_TOP_TESTS := top_status_cycles

TOP_TESTS += $(QUEUE_TOP_TESTS)

.PHONY: $(addprefix test-,$(QUEUE_TOP_TESTS))

$(addprefix test-,$(QUEUE_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*
