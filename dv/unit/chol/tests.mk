CHOL_RTL := rtl/pkg/kt_pkg.sv rtl/pkg/kt_mat_if.sv -f rtl/common/kt_common.f -f rtl/common/kt_common_chk.f \
            -f rtl/chol/kt_chol.f -f rtl/chol/kt_chol_chk.f

UNIT_TESTS += chol chol_small chol_rate chol_fourstate

.PHONY: test-chol test-chol_small test-chol_rate test-chol_fourstate

test-chol:
	$(call tb_run,$(BUILD_DIR)/chol,tb_chol,$(CHOL_RTL) dv/unit/chol/tb_chol.sv,,,kt_chol)

# one core with three contexts: a context count that is not a power of two, and full contention
test-chol_small:
	$(call tb_run,$(BUILD_DIR)/chol_small,tb_chol,-GCores=1 -GContexts=3 -GRandomCases=150 -GRateCases8=60 -GRateCases16=50 $(CHOL_RTL) dv/unit/chol/tb_chol.sv,,,kt_chol)

# interval per inverse against C(U) of the cycle bound, with requests back to back, on the chol build
test-chol_rate:
	$(call tb_run,$(BUILD_DIR)/chol,tb_chol,$(CHOL_RTL) dv/unit/chol/tb_chol.sv,+rate_check,,kt_chol)

# The chol_small configuration in the four-state simulator from reset alone, without a random start
# state, so that an unknown value that reaches a response fails the comparison.
test-chol_fourstate:
	$(call fourstate_run,$(BUILD_DIR)/chol_fourstate,tb_chol,-GCores=1 -GContexts=3 -GRandomCases=150 -GRateCases8=60 -GRateCases16=50 $(CHOL_RTL) dv/unit/chol/tb_chol.sv)
