SCHED_RTL := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_mat_if.sv rtl/pkg/kt_step_if.sv rtl/pkg/kt_hold_if.sv \
             -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
             -f rtl/sched/kt_sched.f -f rtl/sched/kt_sched_chk.f

UNIT_TESTS += sched

.PHONY: test-sched

test-sched:
	$(call tb_run,$(BUILD_DIR)/sched,tb_sched,$(SCHED_RTL) dv/unit/sched/tb_sched.sv,,,kt_bp_sched)

# The scheduler driving the small-matrix engine, with jobs, inverses and outputs from the bit-true
# model, at 8 and then at 16 layers.
SCHED_SME_SOURCES = +incdir+dv/model $(SCHED_RTL) rtl/pkg/kt_re_if.sv rtl/pkg/kt_stat_if.sv \
                    -f rtl/sme/kt_sme.f -f rtl/sme/kt_sme_chk.f dv/unit/sched/tb_sched_sme.sv \
                    $(KT_MODEL_DPI_SOURCES)

SCHED_SME_ARGS ?=

UNIT_TESTS += sched_sme

.PHONY: test-sched_sme

test-sched_sme:
	$(call tb_run,$(BUILD_DIR)/sched_sme,tb_sched_sme,$(SCHED_SME_SOURCES),$(SCHED_SME_ARGS),$(KT_MODEL_DPI_FLAGS),kt_bp_sched)
