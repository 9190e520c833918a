# FAULT TESTS
# Error cases at the ports that only unit tests reached before, on the shared top-level
# testbench build.
FAULT_TOP_TESTS := top_stray_beat top_port_fatal top_errlog_pop top_dfts_reset_points top_abort_wide

TOP_TESTS += $(FAULT_TOP_TESTS)

.PHONY: $(addprefix test-,$(FAULT_TOP_TESTS))

$(addprefix test-,$(FAULT_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*

# At these seeds the memory model sends a stray beat on the ID of a burst whose address still
# waits for ARREADY, which the read manager must drop as well.
STRAY_SEED_TESTS := top_stray_beat_s11 top_stray_beat_s12

TOP_TESTS += $(STRAY_SEED_TESTS)

.PHONY: $(addprefix test-,$(STRAY_SEED_TESTS))

test-top_stray_beat_s11: SEED = 11
test-top_stray_beat_s12: SEED = 12
$(addprefix test-,$(STRAY_SEED_TESTS)): $(TOP_TB_DEP)
	$(TOP_RUN) +test=top_stray_beat

# A late read error on a job's last burst, and a failed descriptor fetch while jobs run.
LATE_TOP_TESTS := top_abort_late top_halt_offer

TOP_TESTS += $(LATE_TOP_TESTS)

.PHONY: $(addprefix test-,$(LATE_TOP_TESTS))

$(addprefix test-,$(LATE_TOP_TESTS)): test-%: $(TOP_TB_DEP)
	$(TOP_RUN) +test=$*
