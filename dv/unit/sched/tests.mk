SCHED_RTL := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_mat_if.sv rtl/pkg/kt_step_if.sv rtl/pkg/kt_hold_if.sv \
             -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
             -f rtl/sched/kt_sched.f -f rtl/sched/kt_sched_chk.f

UNIT_TESTS += sched

.PHONY: test-sched

test-sched:
	$(call tb_run,$(BUILD_DIR)/sched,tb_sched,$(SCHED_RTL) dv/unit/sched/tb_sched.sv,,,kt_bp_sched)
