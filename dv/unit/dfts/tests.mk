DFTS_UNIT_DIR := dv/unit/dfts
DFTS_SOURCES  := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_re_if.sv rtl/pkg/kt_llr_if.sv \
                 rtl/pkg/kt_rd_if.sv rtl/pkg/kt_idft_if.sv rtl/pkg/kt_dfts_if.sv rtl/pkg/kt_hold_if.sv \
                 -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f rtl/sme/kt_sme_gain.sv \
                 -f rtl/idft/kt_idft.f -f rtl/idft/kt_idft_chk.f -f rtl/idft/kt_dfts.f \
                 -f rtl/idft/kt_dfts_chk.f

UNIT_TESTS += dfts_pass dfts_mux

.PHONY: test-dfts_pass test-dfts_mux

test-dfts_pass:
	$(call tb_run,$(BUILD_DIR)/dfts_pass,tb_dfts_pass,$(DFTS_SOURCES) $(DFTS_UNIT_DIR)/tb_dfts_pass.sv,,,kt_dfts_pass)

test-dfts_mux:
	$(call tb_run,$(BUILD_DIR)/dfts_mux,tb_dfts_mux,$(DFTS_SOURCES) $(DFTS_UNIT_DIR)/tb_dfts_mux.sv,,,)
