PACK_UNIT_DIR := dv/unit/pack
PACK_SOURCES  := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_job_if.sv rtl/pkg/kt_llr_if.sv rtl/pkg/kt_prec_if.sv rtl/pkg/kt_dfts_if.sv \
                 rtl/pkg/kt_stat_if.sv rtl/pkg/kt_wr_if.sv rtl/pkg/kt_done_if.sv \
                 -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
                 -f rtl/pack/kt_pack.f -f rtl/pack/kt_pack_chk.f

UNIT_TESTS += pack pack_macros

.PHONY: test-pack test-pack_macros

test-pack:
	$(call tb_run,$(BUILD_DIR)/pack,tb_pack,$(PACK_SOURCES) $(PACK_UNIT_DIR)/tb_pack.sv,,,kt_pack)

# the same run with the gather banks on the fakeram macro models
test-pack_macros:
	$(call tb_run,$(BUILD_DIR)/pack_macros,tb_pack,+define+KT_RAM_MACROS -f dv/macros/macros.f $(PACK_SOURCES) $(PACK_UNIT_DIR)/tb_pack.sv,,,kt_pack)
