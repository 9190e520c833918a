SME_UNIT_DIR := dv/unit/sme
SME_SOURCES  := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_mat_if.sv rtl/pkg/kt_step_if.sv rtl/pkg/kt_re_if.sv \
                rtl/pkg/kt_stat_if.sv -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
                -f rtl/sme/kt_sme.f -f rtl/sme/kt_sme_chk.f

UNIT_TESTS += sme

.PHONY: test-sme

# The second build maps the symbol buffer to the register-file macro models.
test-sme:
	$(call tb_run,$(BUILD_DIR)/sme,tb_sme,+incdir+dv/model $(SME_SOURCES) $(SME_UNIT_DIR)/tb_sme.sv \
	    $(KT_MODEL_DPI_SOURCES),,$(KT_MODEL_DPI_FLAGS),kt_sme_top)
	$(call tb_run,$(BUILD_DIR)/sme_macros,tb_sme,+define+KT_RAM_MACROS +incdir+dv/model -f dv/macros/macros.f \
	    $(SME_SOURCES) $(SME_UNIT_DIR)/tb_sme.sv $(KT_MODEL_DPI_SOURCES),,$(KT_MODEL_DPI_FLAGS),kt_sme_top)

# Step engine against the bit-true model through DPI-C.
SME_STEP_SOURCES := rtl/pkg/kt_pkg.sv rtl/pkg/kt_ctx_if.sv rtl/pkg/kt_mat_if.sv rtl/pkg/kt_step_if.sv rtl/pkg/kt_re_if.sv rtl/pkg/kt_stat_if.sv \
                    -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
                    -f rtl/sme/kt_sme.f -f rtl/sme/kt_sme_chk.f

UNIT_TESTS += sme_step

.PHONY: test-sme_step

test-sme_step:
	$(call tb_run,$(BUILD_DIR)/sme_step,tb_sme_step,+incdir+dv/model +incdir+dv/tb $(SME_STEP_SOURCES) $(SME_UNIT_DIR)/tb_sme_step.sv \
	    $(KT_MODEL_DPI_SOURCES),,$(KT_MODEL_DPI_FLAGS),kt_sme_top)

# Group plan of the step sequencer against a plan made lane by lane, from every start.
UNIT_TESTS += sme_plan

.PHONY: test-sme_plan

test-sme_plan:
	$(call tb_run,$(BUILD_DIR)/sme_plan,tb_sme_plan,rtl/pkg/kt_pkg.sv rtl/sme/kt_sme_step_pkg.sv \
	    $(SME_UNIT_DIR)/tb_sme_plan.sv)
