# QUEUED JOB TESTS
# Jobs queued behind one another and their status records, on the shared top-level testbench build.
QUEUE_TOP_TESTS := top_status_cycles top_tag_reuse

TOP_TESTS += $(QUEUE_TOP_TESTS) top_min_tag_reuse

.PHONY: $(addprefix test-,$(QUEUE_TOP_TESTS)) test-top_min_tag_reuse

$(addprefix test-,$(QUEUE_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*

# Only the minimal build gives UNSUPPORTED records between the good jobs.
test-top_min_tag_reuse: $(TOP_MIN_F) $(TOP_MIN_DEP)
	$(TOP_MIN_RUN) +test=top_tag_reuse
