PREC_TAP_UNIT_DIR := dv/unit/prec_tap
PREC_TAP_SOURCES  := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_sc_if.sv rtl/pkg/kt_mat_if.sv \
                     -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
                     rtl/precoder/kt_precoder_pkg.sv -f rtl/precoder/kt_prec_tap.f \
                     -f rtl/precoder/kt_prec_tap_chk.f

UNIT_TESTS += prec_tap

.PHONY: test-prec_tap

test-prec_tap:
	$(call tb_run,$(BUILD_DIR)/prec_tap,tb_prec_tap,$(PREC_TAP_SOURCES) $(PREC_TAP_UNIT_DIR)/tb_prec_tap.sv,,,kt_prec_chan_tap)
